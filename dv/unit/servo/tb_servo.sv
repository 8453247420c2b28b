// Unit test of the discipline servo in a closed loop with oscillator and secondary models
module tb_servo;
  import wtb_pkg::*;

  localparam longint SLOT = 1024;
  localparam real LSB_NS = 1.0 / 4294967296.0;
  localparam real Q16 = 65536.0;
  localparam real TICK_NS = 20.0;
  localparam real CYCLES_PER_TICK = 7.2;
  localparam longint PAIR_DELAY = 8;
  localparam int EVAL_TICK = 16;
  localparam int REQ_DELAY = 2;
  localparam longint SWITCH_DELAY = 5;
  localparam int DECIDE_TICK = 32;
  localparam int APPLY_TICK = 40;
  localparam longint TIMER_LAG = 4;
  localparam longint CORR_LAG = 3;
  localparam int HIST_DEPTH_TB = 84;
  localparam int BASE_CORR_W = 48;
  localparam int HOLD_CORR_W = 32;
  localparam real PHASE_LIMIT_NS = 20.0;
  localparam real TRIM_LIMIT_LSB = 2.0;

  // Reset gains proposed for the package (Kp = 2^-12 and Ki = 2^-16 per tick and ns)
  localparam logic [GAIN_W-1:0] KP = 16'd16384;
  localparam logic [GAIN_SHIFT_W-1:0] KP_SHIFT = 5'd10;
  localparam logic [GAIN_W-1:0] KI = 16'd16384;
  localparam logic [GAIN_SHIFT_W-1:0] KI_SHIFT = 5'd14;

  // Detector thresholds of the reset set (counts)
  localparam real FAST_ON = 74.0;
  localparam real FAST_OFF = 37.0;
  localparam real SLOW_ON = 94.0;
  localparam real SLOW_OFF = 60.0;
  localparam int FAST_SLOTS = 4;
  localparam int SLOW_SLOTS = 64;
  localparam int CONFIRM_N = 2;
  localparam int CONFIRM_M = 3;

  int checks = 0;
  int errors = 0;
  longint cycle = 0;
  longint watchdog_limit = 0;
  string scenario;
  int seed = 1;
  longint unsigned rng_state;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 40) $display("ERROR: %s (cycle %0d)", what, cycle);
    end
  endtask

  function automatic real rand_unit();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return real'(rng_state >> 11) / 9007199254740992.0;
  endfunction

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #10 clk = !clk;

  wtb_cfg_if cfg_if ();
  wtb_ref_stat_if stat_if ();

  logic [25:0] tick_count = '0;
  offset_t offset = '0;
  logic offset_valid = 1'b0;
  tick_num_t offset_tick = '0;
  logic offset_on_secondary = 1'b0;
  logic failover_req = 1'b0;
  logic fault_fast = 1'b0;
  logic fault_slow = 1'b0;
  logic fault_phase = 1'b0;
  logic [15:0] first_fast_slot = '0;
  logic [15:0] first_slow_slot = '0;
  logic [15:0] first_phase_slot = '0;
  logic sec_distrusted = 1'b0;
  trim_t trim;
  logic signed [BASE_CORR_W-1:0] base_corr;
  logic base_corr_valid;
  logic signed [HOLD_CORR_W-1:0] hold_corr;
  logic hold_corr_valid;
  logic holdover;
  logic sat_fault;

  wtb_servo dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg_if.dst),
      .tick_count         (tick_count),
      .offset             (offset),
      .offset_valid       (offset_valid),
      .offset_tick        (offset_tick),
      .offset_on_secondary(offset_on_secondary),
      .failover_req       (failover_req),
      .fault_fast         (fault_fast),
      .fault_slow         (fault_slow),
      .fault_phase        (fault_phase),
      .first_fast_slot    (first_fast_slot),
      .first_slow_slot    (first_slow_slot),
      .first_phase_slot   (first_phase_slot),
      .sec_distrusted     (sec_distrusted),
      .trim               (trim),
      .base_corr          (base_corr),
      .base_corr_valid    (base_corr_valid),
      .hold_corr          (hold_corr),
      .hold_corr_valid    (hold_corr_valid),
      .holdover           (holdover),
      .sat_fault          (sat_fault),
      .stat               (stat_if.servo)
  );

  cfg_t  cfg;
  logic  cfg_load = 1'b0;
  trim_t manual_trim = '0;

  assign cfg_if.active = cfg;
  assign cfg_if.load = cfg_load;
  assign stat_if.manual_trim = manual_trim;

  // Scenario settings
  int total_slots = 100;
  real rate_base = 0.0;
  real rate_fault = 0.0;
  int onset_slot = -1;
  int ramp_start = -1;
  int ramp_end = -1;
  real ramp_to = 0.0;
  real jitter_ns = 0.0;
  bit detector_on = 1'b0;
  int recover_slot = -1;
  int failback_slot = -1;
  int script_slot = -1;
  int load_slot = -1;
  real feed_ppm = 0.0;
  int script_first = 0;
  bit script_fast = 1'b0;
  int distrust_slot = -1;
  int trust_slot = -1;

  // Oscillator, primary and secondary models
  real pri_ns[];
  longint sec_raw[];
  longint inc_vis[];
  longint corr_vis[];
  bit on_sec_at[];
  real rate_inc = 0.0;
  real rate_sys_now = 0.0;
  bit on_secondary_state = 1'b0;
  longint switch_at = -1;
  longint rephase_at = -1;
  bit pairs_on = 1'b1;

  function automatic real rate_sys(longint k);
    real slot_pos;
    real rate;
    slot_pos = real'(k) / real'(SLOT);
    rate = rate_base;
    if (ramp_start >= 0 && slot_pos >= real'(ramp_start)) begin
      if (slot_pos >= real'(ramp_end)) rate = ramp_to;
      else
        rate = rate_base + (ramp_to - rate_base) * (slot_pos - real'(ramp_start)) /
            real'(ramp_end - ramp_start);
    end
    if (onset_slot >= 0 && k >= longint'(onset_slot) * SLOT) rate += rate_fault;
    if (recover_slot >= 0 && k >= longint'(recover_slot) * SLOT) rate = rate_base;
    return rate;
  endfunction

  // Detector model: slot deviations, window sums, N of M, first over-threshold slot
  real dev_acc = 0.0;
  real dev_hist[$];
  bit fast_over_hist[$];
  bit slow_over_hist[$];
  bit fast_under_hist[$];
  bit slow_under_hist[$];
  bit det_fast = 1'b0;
  bit det_slow = 1'b0;
  int det_first_fast = 0;
  int det_first_slow = 0;
  bit script_req = 1'b0;
  bit req_level = 1'b0;
  longint req_rise_at = -1;

  function automatic real window_sum(int slots);
    real sum;
    sum = 0.0;
    for (int i = 0; i < slots && i < dev_hist.size(); i++) sum += dev_hist[dev_hist.size()-1-i];
    return sum;
  endfunction

  function automatic int count_bits(bit hist[$], int m);
    int count;
    count = 0;
    for (int i = 0; i < m && i < hist.size(); i++) count += hist[hist.size()-1-i];
    return count;
  endfunction

  task automatic detector_eval(int slot_number);
    real fast_value;
    real slow_value;
    bit  fast_over;
    bit  slow_over;
    dev_hist.push_back(dev_acc);
    dev_acc = 0.0;
    fast_value = window_sum(FAST_SLOTS);
    slow_value = window_sum(SLOW_SLOTS);
    fast_over = abs_real(fast_value) > FAST_ON;
    slow_over = abs_real(slow_value) > SLOW_ON;
    if (!det_fast && fast_over && count_bits(fast_over_hist, CONFIRM_M) == 0)
      det_first_fast = slot_number;
    if (!det_slow && slow_over && count_bits(slow_over_hist, CONFIRM_M) == 0)
      det_first_slow = slot_number;
    fast_over_hist.push_back(fast_over);
    slow_over_hist.push_back(slow_over);
    fast_under_hist.push_back(abs_real(fast_value) < FAST_OFF);
    slow_under_hist.push_back(abs_real(slow_value) < SLOW_OFF);
    if (count_bits(fast_over_hist, CONFIRM_M) >= CONFIRM_N) det_fast = 1'b1;
    else if (count_bits(fast_under_hist, CONFIRM_M) == CONFIRM_M) det_fast = 1'b0;
    if (count_bits(slow_over_hist, CONFIRM_M) >= CONFIRM_N) det_slow = 1'b1;
    else if (count_bits(slow_under_hist, CONFIRM_M) == CONFIRM_M) det_slow = 1'b0;
  endtask

  task automatic detector_clear();
    dev_hist.delete();
    fast_over_hist.delete();
    slow_over_hist.delete();
    fast_under_hist.delete();
    slow_under_hist.delete();
    det_fast = 1'b0;
    det_slow = 1'b0;
  endtask

  // Real-valued reference model of the loop, written from the servo rules
  real m_trim = 0.0;
  real m_integ = 0.0;
  real m_shift = 0.0;
  real m_hist[$];
  real m_estimate[$];
  bit m_armed = 1'b0;
  bit m_pair_seen = 1'b0;
  bit m_on_sec = 1'b0;
  real m_err = 0.0;
  bit m_err_valid = 1'b0;
  bit m_holdover = 1'b0;
  int m_step = 0;
  bit m_leave = 1'b0;
  int m_reach = 0;
  bit m_clipped = 1'b0;
  int m_cause = 0;
  real m_feed = 0.0;
  bit m_distrust_apply = 1'b0;
  longint m_feed_at = -1;
  real expect_hold = 0.0;
  real expect_hold_tol = 0.0;
  bit expect_corr = 1'b0;
  longint restore_at = -1;
  real max_trim_diff = 0.0;
  int restores = 0;

  function automatic real model_limit();
    return real'(cfg.servo_clamp[31] ? 32'h7FFF_FFFF : cfg.servo_clamp);
  endfunction

  function automatic real model_clamp(real value);
    real limit;
    limit = model_limit();
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic bit model_servo_on();
    return cfg.servo_kp != 0 || cfg.servo_ki != 0;
  endfunction

  function automatic int window_span(logic [WIN_W-1:0] win);
    int bounded;
    bounded = int'(win);
    if (bounded < 10) bounded = 10;
    if (bounded > 16) bounded = 16;
    return 1 << (bounded - 10);
  endfunction

  function automatic int reach_of(int current, int first, int span);
    int age;
    age = (current - first) & 32'hFFFF;
    if (age >= 128) return 255;
    return age + span;
  endfunction

  // Effects that become visible in cycle k, in the order the servo rules give them
  task automatic model_cycle(longint k, cfg_t old_cfg);
    int  phase;
    int  slot_number;
    real delta;
    phase = int'(k % SLOT);
    slot_number = int'(k / SLOT);

    if (!model_servo_on()) begin
      m_trim  = model_clamp(real'(manual_trim));
      m_integ = m_trim;
    end else if (cfg_load && m_armed) begin
      delta   = real'(longint'(cfg.sec_inc) - longint'(old_cfg.sec_inc));
      m_trim  = model_clamp(m_trim - delta);
      m_integ = model_clamp(m_integ - delta);
      m_shift = m_shift - delta;
      if (cfg.pri_inc != old_cfg.pri_inc) begin
        m_feed = real'(longint'(cfg.pri_inc) - longint'(old_cfg.pri_inc)) *
            real'(cfg.det_expect) / 67108864.0;
        m_feed_at = k + 3;
      end
    end
    if (cfg_load) m_armed = 1'b1;

    if (k == m_feed_at && model_servo_on()) begin
      m_trim  = model_clamp(m_trim + m_feed);
      m_integ = model_clamp(m_integ + m_feed);
      m_shift = m_shift + m_feed;
    end

    if (phase == DECIDE_TICK) begin
      bit trusted;
      int reach_fast;
      int reach_slow;
      trusted = m_pair_seen && !m_on_sec && !failover_req;
      m_step  = 0;
      m_leave = 1'b0;
      if (m_holdover) m_leave = trusted;
      else if (m_pair_seen && !trusted) m_step = 2;
      if ((!m_holdover || m_leave) && trusted && m_err_valid && model_servo_on() && !sec_distrusted)
        m_step = 1;
      if (m_step == 2) begin
        reach_fast = reach_of(slot_number, int'(first_fast_slot), window_span(cfg.det_fast_win));
        reach_slow = reach_of(slot_number, int'(first_slow_slot), window_span(cfg.det_slow_win));
        m_reach = 1;
        m_cause = 0;
        if (fault_fast && reach_fast > m_reach) begin
          m_reach = reach_fast;
          m_cause = 1;
        end
        if (fault_slow && reach_slow > m_reach) begin
          m_reach = reach_slow;
          m_cause = 2;
        end
        m_clipped = 1'b0;
        if (m_reach > m_hist.size() || m_reach > HIST_DEPTH_TB) begin
          m_reach   = (m_hist.size() < HIST_DEPTH_TB) ? m_hist.size() : HIST_DEPTH_TB;
          m_clipped = 1'b1;
        end
      end
    end

    if (phase == APPLY_TICK) m_distrust_apply = sec_distrusted;

    if (phase == APPLY_TICK + 1) begin
      real old_trim;
      int  size_before;
      old_trim = m_trim;
      size_before = m_hist.size();
      m_hist.push_back(old_trim - m_shift);
      m_estimate.push_back(m_integ - m_shift);
      if (m_step == 1 && model_servo_on() && !m_distrust_apply) begin
        m_trim = model_clamp(
            real'(cfg.servo_kp) * (2.0 ** -real'(cfg.servo_kp_shift)) * m_err + m_integ);
        m_integ = model_clamp(
            m_integ + real'(cfg.servo_ki) * (2.0 ** -real'(cfg.servo_ki_shift)) * m_err);
      end else if (m_step == 2 && model_servo_on() && m_reach > 0) begin
        real restored;
        real excess;
        restored = m_estimate[size_before-m_reach];
        excess   = 0.0;
        for (int i = size_before - m_reach + 1; i <= size_before; i++)
        excess += real'(SLOT) * (m_hist[i] - restored);
        m_trim = model_clamp(restored + m_shift);
        m_integ = m_trim;
        expect_hold = -excess / Q16;
        expect_hold_tol = real'(m_reach) / 32.0 + 1.0;
        expect_corr = 1'b1;
        restore_at = k;
        restores++;
      end
      if (m_step == 2) m_holdover = 1'b1;
      else if (m_leave) m_holdover = 1'b0;
      while (m_hist.size() > 2 * HIST_DEPTH_TB) begin
        void'(m_hist.pop_front());
        void'(m_estimate.pop_front());
      end
    end

    if (phase == 0) m_err_valid = 1'b0;
  endtask

  task automatic model_pair(logic valid, logic [7:0] tick, logic on_sec, offset_t value, longint k);
    int phase;
    phase = int'(k % SLOT);
    if (!valid) return;
    m_pair_seen = 1'b1;
    m_on_sec = on_sec;
    if (phase != 0 && phase <= 24 && tick == 0) begin
      m_err = real'(value);
      m_err_valid = !on_sec;
    end
  endtask

  // Measurements
  real phase_at_64 = 0.0;
  real max_phase_after_64 = 0.0;
  real max_phase_step = 0.0;
  real hold_corr_ns = 0.0;
  real crystal_error_max = 0.0;
  real holdover_rate_ppm = 0.0;
  longint onset_tick = -1;
  real onset_pri = 0.0;
  real onset_rate = 0.0;
  longint corr_cycle = -1;
  longint cum_hold = 0;
  longint out_offset = 0;
  real out_prev = 0.0;
  bit out_prev_valid = 1'b0;
  real max_out_step_error = 0.0;
  bit saw_sat = 1'b0;
  bit saw_holdover = 1'b0;
  bit saw_leave = 1'b0;
  bit saw_clipped = 1'b0;
  trim_t frozen_trim;
  longint frozen_from = -1;
  int frozen_checks = 0;
  real feed_expected = 0.0;
  trim_t trim_before_load;
  longint load_cycle = -1;
  real phase_before_load = 0.0;
  real max_phase_after_feed = 0.0;
  int updates_after_leave = 0;
  bit saw_sat_release = 1'b0;
  int continuity_checks = 0;
  real gain_change_step = 0.0;
  trim_t trim_at_load_minus;
  longint pending_hold_at = -1;
  longint pending_hold = 0;
  real sec_error_before = 0.0;
  trim_t distrust_trim;
  int distrust_checks = 0;
  int updates_in_distrust = 0;
  int updates_after_trust = 0;
  real phase_at_end = 0.0;
  longint rate_from = -1;

  function automatic real phase_error(longint k);
    return pri_ns[k] - real'(sec_raw[k]) * LSB_NS;
  endfunction

  // Scenarios: settings, then events at slot boundaries
  task automatic setup();
    cfg = cfg_reset();
    if (cfg.servo_kp != KP || cfg.servo_kp_shift != KP_SHIFT || cfg.servo_ki != KI ||
        cfg.servo_ki_shift != KI_SHIFT) begin
      $display(
          "note: the reset set has other servo gains, the test uses Kp %0d >> %0d, Ki %0d >> %0d",
          KP, KP_SHIFT, KI, KI_SHIFT);
    end
    cfg.servo_kp = KP;
    cfg.servo_kp_shift = KP_SHIFT;
    cfg.servo_ki = KI;
    cfg.servo_ki_shift = KI_SHIFT;
    case (scenario)
      "lock": begin
        rate_base   = 50.0;
        total_slots = 100;
      end
      "lock_neg": begin
        rate_base   = -50.0;
        total_slots = 100;
      end
      "track": begin
        rate_base   = -50.0;
        ramp_start  = 20;
        ramp_end    = 80;
        ramp_to     = 30.0;
        jitter_ns   = 1.389;
        total_slots = 140;
      end
      "clamp": begin
        rate_base   = 300.0;
        load_slot   = 100;
        ramp_start  = 40;
        ramp_end    = 41;
        ramp_to     = 100.0;
        total_slots = 110;
      end
      "hold_slow": begin
        rate_base     = 20.0;
        rate_fault    = 300.0;
        onset_slot    = 70;
        detector_on   = 1'b1;
        failback_slot = 140;
        total_slots   = 160;
      end
      "hold_noise": begin
        rate_base     = 50.0;
        rate_fault    = 300.0;
        jitter_ns     = 1.389;
        onset_slot    = 130;
        detector_on   = 1'b1;
        failback_slot = 200;
        total_slots   = 220;
      end
      // The settled case leaves the loop 64 slots to settle before the restore point
      "hold_fast", "hold_fast_settled": begin
        rate_base     = -30.0;
        rate_fault    = 5000.0;
        onset_slot    = (scenario == "hold_fast") ? 100 : 130;
        detector_on   = 1'b1;
        failback_slot = onset_slot + 15;
        total_slots   = onset_slot + 30;
      end
      "hold_ramp": begin
        rate_base     = -30.0;
        onset_slot    = 130;
        ramp_start    = 130;
        ramp_end      = 140;
        ramp_to       = 5000.0;
        detector_on   = 1'b1;
        failback_slot = 150;
        total_slots   = 165;
      end
      "case3": begin
        rate_base   = 0.0;
        rate_fault  = -300.0;
        onset_slot  = 70;
        detector_on = 1'b1;
        total_slots = 140;
      end
      "case6": begin
        rate_base    = 0.0;
        load_slot    = 70;
        total_slots  = 120;
        script_slot  = 100;
        script_first = 99;
      end
      "feedforward", "feedforward_neg": begin
        rate_base    = 50.0;
        load_slot    = 100;
        total_slots  = 150;
        script_slot  = 130;
        script_first = 129;
      end
      // The crystal moves by 30 ppm while the secondary is distrusted. Distrust starts
      // between the decision and the apply tick and ends there, so both checks are used.
      "distrust": begin
        rate_base     = 50.0;
        ramp_start    = 72;
        ramp_end      = 73;
        ramp_to       = 80.0;
        distrust_slot = 68;
        trust_slot    = 90;
        total_slots   = 130;
      end
      "hold_fast_only": begin
        rate_base    = 5.0;
        rate_fault   = 6000.0;
        onset_slot   = 100;
        recover_slot = 102;
        detector_on  = 1'b1;
        total_slots  = 115;
      end
      "gains": begin
        rate_base   = 50.0;
        jitter_ns   = 1.389;
        load_slot   = 70;
        total_slots = 120;
      end
      "clip": begin
        rate_base    = 50.0;
        total_slots  = 40;
        script_slot  = 20;
        script_first = 19;
      end
      "manual": begin
        cfg.servo_kp = '0;
        cfg.servo_ki = '0;
        load_slot    = 20;
        rate_base    = 50.0;
        total_slots  = 40;
      end
      default: begin
        $display("TEST FAILED: unknown scenario %s", scenario);
        $fatal(1);
      end
    endcase
  endtask

  // Loads at a slot boundary: the first one re-arms nothing and repeats the set
  task automatic slot_events(int slot_number, longint k);
    cfg_load = 1'b0;
    if (slot_number == 1) cfg_load = 1'b1;
    case (scenario)
      "case6": begin
        if (slot_number == load_slot) begin
          cfg.sec_inc = SEC_INC_RESET + inc_t'(40'd8589935);
          cfg_load = 1'b1;
        end
      end
      "feedforward", "feedforward_neg": begin
        if (slot_number == load_slot) begin
          feed_ppm = (scenario == "feedforward") ? 100.0 : -100.0;
          cfg.pri_inc = inc_t'(longint'(cfg.pri_inc) +
                               longint'(real'(cfg.pri_inc) * feed_ppm * 1.0e-6));
          rate_inc = feed_ppm;
          cfg_load = 1'b1;
        end
      end
      "gains": begin
        if (slot_number == load_slot) begin
          cfg.servo_kp = 16'd23000;
          cfg.servo_kp_shift = 5'd11;
          cfg.servo_ki = 16'd40000;
          cfg.servo_ki_shift = 5'd17;
          cfg_load = 1'b1;
        end
      end
      "clamp": begin
        if (slot_number == load_slot) begin
          cfg.servo_clamp = 32'd4294967;
          cfg_load = 1'b1;
        end
      end
      "manual": begin
        if (slot_number == load_slot) begin
          cfg.servo_kp = KP;
          cfg.servo_ki = KI;
          cfg_load = 1'b1;
        end
      end
      default: ;
    endcase
  endtask

  // Cycle loop
  cfg_t prev_cfg;

  initial begin
    longint total;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "lock";
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    setup();
    total = longint'(total_slots) * SLOT;
    if (load_slot >= 0) load_cycle = longint'(load_slot) * SLOT;
    watchdog_limit = total + 5000;
    pri_ns = new[int'(total + 16)];
    sec_raw = new[int'(total + 16)];
    inc_vis = new[int'(total + 16)];
    corr_vis = new[int'(total + 16)];
    on_sec_at = new[int'(total + 16)];
    $display("scenario %s, seed %0d, %0d slots", scenario, seed, total_slots);

    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    prev_cfg = cfg;

    for (longint k = 0; k < total; k++) begin
      int phase;
      int slot_number;
      if (k > 0) begin
        @(posedge clk);
        #1;
      end
      cycle = k;
      phase = int'(k % SLOT);
      slot_number = int'(k / SLOT);
      prev_cfg = cfg;
      tick_count = 26'(k);

      // Boundary events and loads
      if (phase == 0) slot_events(slot_number, k);
      else cfg_load = 1'b0;
      if (phase == 0 && k == load_cycle && scenario == "manual") trim_before_load = trim;

      // Primary and its clock
      rate_sys_now = rate_sys(k);
      if (k == 0) begin
        pri_ns[0] = 0.0;
      end else begin
        pri_ns[k] = pri_ns[k-1] + TICK_NS * (1.0 + (rate_sys_now + rate_inc) * 1.0e-6);
      end
      dev_acc += CYCLES_PER_TICK * rate_sys_now * 1.0e-6;
      if (k == rephase_at) begin
        pri_ns[k] = real'(sec_raw[k-1]) * LSB_NS + TICK_NS;
      end

      // Detector and fault unit
      if (phase == EVAL_TICK && slot_number > 0 && detector_on) detector_eval(slot_number);
      if (phase == EVAL_TICK && slot_number == script_slot) script_req = 1'b1;
      if (phase == EVAL_TICK + REQ_DELAY) begin
        bit level;
        level = det_fast || det_slow || script_req;
        if (level && !req_level) req_rise_at = k;
        req_level = level;
      end
      if (phase == EVAL_TICK) begin
        fault_fast = det_fast;
        fault_slow = det_slow || script_req;
        first_fast_slot = 16'(det_first_fast);
        first_slow_slot = script_req ? 16'(script_first) : 16'(det_first_slow);
      end
      failover_req = req_level;
      if (distrust_slot >= 0) begin
        sec_distrusted = (k >= longint'(distrust_slot) * SLOT + 36) &&
            (k < longint'(trust_slot) * SLOT + 36);
      end
      if (onset_slot >= 0 && k == longint'(onset_slot) * SLOT) begin
        onset_tick = k;
        onset_pri  = pri_ns[k];
        onset_rate = TICK_NS * (1.0 + rate_base * 1.0e-6);
      end

      // Failback: the cause goes away, the primary is re-phased, then the output returns
      if (failback_slot >= 0 && slot_number == failback_slot && phase == 0) begin
        recover_slot = failback_slot;
        detector_clear();
        det_first_fast = 0;
        det_first_slow = 0;
      end
      if (failback_slot >= 0 && slot_number == failback_slot + 1 && phase == 100) begin
        rephase_at = k + 1;
      end
      if (failback_slot >= 0 && slot_number == failback_slot + 3 && phase == 0) begin
        on_secondary_state = 1'b0;
        switch_at = -1;
      end

      if (req_level && !on_secondary_state && switch_at < 0) switch_at = k + SWITCH_DELAY;
      if (k == switch_at) on_secondary_state = 1'b1;
      if (failback_slot >= 0 && slot_number >= failback_slot + 3) on_secondary_state = 1'b0;
      on_sec_at[k] = on_secondary_state;

      // Secondary driven by the trim seen TIMER_LAG cycles earlier
      if (k == 0) begin
        sec_raw[0] = 0;
      end else begin
        longint step;
        step = (k >= TIMER_LAG) ? inc_vis[k-TIMER_LAG] : longint'(SEC_INC_RESET);
        if (k >= CORR_LAG) step += corr_vis[k-CORR_LAG];
        sec_raw[k] = sec_raw[k-1] + step;
      end

      // Pair of tick k - PAIR_DELAY
      offset_valid = 1'b0;
      if (k >= PAIR_DELAY + 32 && ((k - PAIR_DELAY) % 16) == 0 && pairs_on) begin
        longint j;
        real measured;
        j = k - PAIR_DELAY;
        measured = phase_error(j);
        if (jitter_ns > 0.0) measured += (2.0 * rand_unit() - 1.0) * jitter_ns;
        offset = offset_t'($floor(measured * Q16));
        offset_valid = 1'b1;
        offset_tick = tick_num_t'(j);
        offset_on_secondary = on_sec_at[j];
      end

      if (scenario == "manual") begin
        if (slot_number < 10) manual_trim = 32'sd1000000;
        else if (slot_number < 19) manual_trim = 32'sd30000000;
        else manual_trim = 32'sd5000;
      end

      #1;
      // Outputs of cycle k
      inc_vis[k]  = longint'(cfg.sec_inc) + longint'(trim);
      corr_vis[k] = base_corr_valid ? longint'(base_corr) : 0;
      model_cycle(k, prev_cfg);
      model_pair(offset_valid, offset_tick, offset_on_secondary, offset, k);
      run_checks(k, phase, slot_number);
    end

    report();
  end

  // Checks of cycle k
  task automatic run_checks(longint k, int phase, int slot_number);
    real diff;
    real perr;

    // Trim against the reference model
    if (model_servo_on() || scenario == "manual") begin
      diff = abs_real(real'(trim) - m_trim);
      if (diff > max_trim_diff) max_trim_diff = diff;
      if (phase == APPLY_TICK + 1 || phase == 0 || phase == 3) begin
        check(diff <= TRIM_LIMIT_LSB, $sformatf(
              "trim %0d differs from the model %.2f by %.2f LSB", trim, m_trim, diff));
      end
    end
    // First cycle after the reset, before any clock edge has updated the flags
    if (k == 0) begin
      check(sat_fault == (abs_real(m_trim) >= model_limit()), $sformatf(
            "saturation fault %0d out of reset, model trim %.2f", sat_fault, m_trim));
      check(!holdover, "holdover out of reset");
      check(stat_if.servo_status[1] == sat_fault, "status saturation bit out of reset");
    end
    if (phase == 5) begin
      check(trim <= trim_t'(model_limit()) && trim >= -trim_t'(model_limit()),
            "trim outside the clamp");
      check(sat_fault == ((trim == trim_t'(model_limit())) || (trim == -trim_t'(model_limit()))),
            $sformatf("saturation fault %0d with trim %0d", sat_fault, trim));
      check(holdover == m_holdover, $sformatf("holdover %0d, model %0d", holdover, m_holdover));
      check(stat_if.servo_trim == trim, "status trim");
      check(stat_if.servo_status[0] == holdover, "status holdover bit");
      check(stat_if.servo_status[1] == sat_fault, "status saturation bit");
      check(stat_if.servo_status[2] == model_servo_on(), "status servo bit");
      if (sat_fault) saw_sat = 1'b1;
      if (holdover) saw_holdover = 1'b1;
    end

    // Phase error of the closed loop (ticks well before any fault)
    if (phase == 0 && slot_number == 64 && (onset_slot < 0 || onset_slot > 64)) begin
      phase_at_64 = phase_error(k);
    end
    if (phase == 0 && slot_number >= 64 && !holdover && !m_holdover &&
        (onset_slot < 0 || slot_number <= onset_slot) && scenario != "clamp" &&
        scenario != "manual") begin
      perr = abs_real(phase_error(k));
      if (perr > max_phase_after_64) max_phase_after_64 = perr;
      check(perr <= PHASE_LIMIT_NS, $sformatf("phase error %.3f ns at slot %0d", perr, slot_number
            ));
    end

    // Base correction and bundle fields
    if (base_corr_valid) begin
      check(expect_corr, "base correction without a restore in the model");
      check(abs_real(real'(hold_corr) - expect_hold) <= expect_hold_tol, $sformatf(
            "hold_corr %0d, model %.2f (tolerance %.2f)", hold_corr, expect_hold, expect_hold_tol));
      check(base_corr == (BASE_CORR_W'(hold_corr) <<< 16), "base_corr is hold_corr in 2^-32 ns");
      hold_corr_ns = real'(hold_corr) / Q16;
      corr_cycle   = k;
      expect_corr  = 1'b0;
    end
    if (k == restore_at && restore_at >= 0) begin
      check(base_corr_valid, "no base correction in the cycle after the apply tick");
      check(stat_if.servo_status[5:4] == 2'(m_cause), $sformatf(
            "restore cause %0d, model %0d", stat_if.servo_status[5:4], m_cause));
      check(stat_if.servo_status[3] == m_clipped, "clipped reach bit");
    end
    if (hold_corr_valid) begin
      // bundle of tick k+1: sec_next = secondary(k+2) is the first corrected value
      check(k == corr_cycle + 1, "hold_corr_valid one cycle after the base correction");
    end
    check_output_continuity(k);

    // Frozen trim in holdover
    if (holdover && frozen_from < 0) begin
      frozen_from = k;
      frozen_trim = trim;
    end
    if (!holdover) frozen_from = -1;
    if (holdover && phase == 100 && k > frozen_from + SLOT) begin
      check(trim == frozen_trim, "trim moved in holdover");
      frozen_checks++;
    end
    if (saw_holdover && !holdover) saw_leave = 1'b1;
    if (saw_leave && phase == APPLY_TICK + 2 && stat_if.servo_status[6]) updates_after_leave++;
    if (stat_if.servo_status[3]) saw_clipped = 1'b1;
    if (saw_sat && !sat_fault) saw_sat_release = 1'b1;

    scenario_checks(k, phase, slot_number);
  endtask

  // Output model of the failover side: the offset takes -hold_corr when the interpolator loads
  // the first corrected value, so the output advances by one increment across the correction
  task automatic check_output_continuity(longint k);
    real out_now;
    real step_error;
    if (hold_corr_valid) begin
      pending_hold_at = k + 2;
      pending_hold = longint'(hold_corr) <<< 16;
    end
    if (k == pending_hold_at) cum_hold += pending_hold;
    out_now = real'(sec_raw[k] - cum_hold) * LSB_NS;
    if (out_prev_valid) begin
      step_error = abs_real(out_now - out_prev - TICK_NS);
      if (step_error > max_out_step_error) max_out_step_error = step_error;
      if (k >= pending_hold_at - 3 && k <= pending_hold_at + 3 && pending_hold_at >= 0) begin
        check(step_error < 0.01, $sformatf(
              "output steps by %.3f ns at the correction", out_now - out_prev));
        continuity_checks++;
      end
    end
    out_prev = out_now;
    out_prev_valid = 1'b1;
  endtask

  function automatic real crystal_time(longint k);
    return onset_pri + real'(k - onset_tick) * onset_rate;
  endfunction

  task automatic scenario_checks(longint k, int phase, int slot_number);
    real value;
    // Secondary against crystal time in holdover
    if (onset_tick >= 0 && corr_cycle >= 0) begin
      if (k == corr_cycle) sec_error_before = real'(sec_raw[k]) * LSB_NS - crystal_time(k);
      if (phase == 0 && k > corr_cycle + 8 && holdover &&
          (failback_slot < 0 || slot_number < failback_slot)) begin
        value = abs_real(real'(sec_raw[k]) * LSB_NS - crystal_time(k));
        if (value > crystal_error_max) crystal_error_max = value;
        check(value <= PHASE_LIMIT_NS, $sformatf(
              "secondary %.3f ns from crystal time in holdover", value));
        if (rate_from < 0) begin
          rate_from = k;
        end else begin
          holdover_rate_ppm = ((real'(sec_raw[k] - sec_raw[rate_from]) * LSB_NS) /
                               real'(k - rate_from) / onset_rate - 1.0) * 1.0e6;
        end
      end
    end

    case (scenario)
      "distrust": begin
        if (slot_number == distrust_slot && phase == 36) distrust_trim = trim;
        if (slot_number >= distrust_slot && slot_number <= trust_slot && phase == 100) begin
          check(trim == distrust_trim, $sformatf(
                "trim moved while distrusted, slot %0d", slot_number));
          distrust_checks++;
        end
        if (phase == APPLY_TICK + 2 && stat_if.servo_status[6]) begin
          if (slot_number >= distrust_slot && slot_number <= trust_slot) updates_in_distrust++;
          if (slot_number > trust_slot) updates_after_trust++;
        end
        if (slot_number == total_slots - 1 && phase == 0) phase_at_end = phase_error(k);
      end
      "clamp": begin
        if (k == load_cycle) begin
          check(trim == 32'sd4294967, $sformatf(
                "trim %0d not at the new clamp in the load cycle", trim));
        end
      end
      "case6": begin
        if (load_cycle >= 0 && (k == load_cycle || k == load_cycle + 1)) begin
          check(
              inc_vis[k] == inc_vis[load_cycle-1], $sformatf(
              "effective increment moved at the load by %0d LSB", inc_vis[k] - inc_vis[load_cycle-1]
              ));
        end
        if (load_cycle >= 0 && k == load_cycle + 5) begin
          check(longint'(trim) == longint'(trim_at_load_minus) - 64'd8589935,
                "trim not shifted by minus the nominal change");
        end
        if (load_cycle >= 0 && k == load_cycle - 1) trim_at_load_minus = trim;
      end
      "feedforward", "feedforward_neg": begin
        if (load_cycle >= 0 && k == load_cycle - 1) begin
          trim_at_load_minus = trim;
          phase_before_load  = phase_error(k);
        end
        if (load_cycle >= 0 && k == load_cycle + 3) begin
          feed_expected = m_feed;
          check(abs_real(real'(trim) - real'(trim_at_load_minus) - m_feed) <= 1.0, $sformatf(
                "feed-forward step %0d LSB, expected %.2f", trim - trim_at_load_minus, m_feed));
        end
        if (load_cycle >= 0 && k > load_cycle && k < load_cycle + 20 * SLOT && phase == 0) begin
          value = abs_real(phase_error(k) - phase_before_load);
          if (value > max_phase_after_feed) max_phase_after_feed = value;
          check(value <= 0.5, $sformatf("phase moved %.3f ns after the feed-forward", value));
        end
      end
      "gains": begin
        if (k == load_cycle) check(trim == trim_at_load_minus, "trim moved at the gains load");
        if (load_cycle >= 0 && k == load_cycle - 1) trim_at_load_minus = trim;
        // A lost integrator would drop the trim by the whole 50 ppm. The proportional term
        // alone moves it by at most about 30 ppm with this jitter and these gains.
        if (load_cycle >= 0 && k == load_cycle + longint'(APPLY_TICK) + 1) begin
          gain_change_step = real'(trim - trim_at_load_minus) * LSB_NS / TICK_NS * 1.0e6;
          check(abs_real(gain_change_step) < 30.0, $sformatf(
                "trim moved %.3f ppm at the first update with the new gains", gain_change_step));
        end
      end
      "manual": begin
        if (k == load_cycle) begin
          check(trim == trim_before_load, "trim jumped when the servo took over");
          check(stat_if.servo_status[2] == 1'b1, "servo bit not set after the gains load");
        end
        if (slot_number < 19 && phase == 7) begin
          check(trim == trim_t'(model_clamp(real'(manual_trim))), "manual trim not used");
        end
      end
      default: ;
    endcase
  endtask

  task automatic report();
    bit ok;
    ok = 1'b1;
    $display("max trim difference to the real-valued model: %.3f LSB (limit %.0f LSB)",
             max_trim_diff, TRIM_LIMIT_LSB);
    case (scenario)
      "lock", "lock_neg", "track", "gains": begin
        $display("TARGET servo phase error after 64 slots: %.3f ns (requirement +-%.0f ns)",
                 phase_at_64, PHASE_LIMIT_NS);
        $display("max phase error from slot 64 on: %.3f ns", max_phase_after_64);
        check(abs_real(phase_at_64) <= PHASE_LIMIT_NS, "phase error at slot 64");
      end
      "clamp": begin
        check(saw_sat, "saturation fault never raised");
        check(saw_sat_release, "saturation fault never released");
      end
      "hold_slow", "hold_noise", "hold_fast", "hold_fast_settled", "hold_ramp", "hold_fast_only",
          "case3": begin
        $display("holdover restore: reach %0d slots, cause %0d, hold_corr %.3f ns", m_reach,
                 m_cause, hold_corr_ns);
        $display("secondary vs crystal time: %.3f ns before the correction, max %.3f ns after",
                 sec_error_before, crystal_error_max);
        $display("secondary rate in holdover vs the rate before the fault: %.4f ppm",
                 holdover_rate_ppm);
        check(restores == 1, $sformatf("%0d restores, expected 1", restores));
        check(corr_cycle >= 0, "no base correction");
        check(rate_from >= 0, "no holdover phase measured");
        check(abs_real(holdover_rate_ppm) <= 1.0, "holdover rate off by more than 1 ppm");
        check(frozen_checks > 0, "trim never checked in holdover");
        check(continuity_checks > 0, "output continuity never checked");
        $display("output step error around the correction: max %.4f ns over the run",
                 max_out_step_error);
        if (scenario == "hold_fast_only") begin
          check(m_cause == 1, "fast-only fault did not restore from the fast window");
        end else if (scenario == "case3") begin
          check(hold_corr_ns > 100.0 && hold_corr_ns < 190.0, $sformatf(
                "case 3 correction %.1f ns outside 100 to 190 ns", hold_corr_ns));
        end
        if (failback_slot >= 0) begin
          check(saw_leave, "holdover never left after failback");
          check(updates_after_leave > 0, "loop did not resume after failback");
        end
      end
      "case6", "feedforward", "feedforward_neg": begin
        $display("restore after the load: hold_corr %.3f ns, trim %0d, model %.2f", hold_corr_ns,
                 trim, m_trim);
        check(restores == 1, $sformatf("%0d restores, expected 1", restores));
        check(abs_real(hold_corr_ns) < 1.0, "restore after a load corrects more than 1 ns");
        if (scenario != "case6") begin
          $display("feed-forward %.2f LSB, max phase change %.3f ns in 20 slots", feed_expected,
                   max_phase_after_feed);
        end
      end
      "distrust": begin
        $display(
            "distrust: %0d frozen-trim checks, %0d updates after, phase error %.3f ns at the end",
            distrust_checks, updates_after_trust, phase_at_end);
        check(distrust_checks == trust_slot - distrust_slot + 1,
              "trim not checked while distrusted");
        check(updates_in_distrust == 0, "loop updated while distrusted");
        check(updates_after_trust >= trust_slot - distrust_slot, "loop did not resume");
        check(abs_real(phase_at_end) <= PHASE_LIMIT_NS, "phase error after the loop resumed");
      end
      "clip": begin
        check(saw_clipped, "restore did not report the clipped reach");
        check(restores == 1, "no restore");
      end
      default: ;
    endcase
    check(max_trim_diff <= TRIM_LIMIT_LSB, "trim left the 2 LSB band of the model");
    if (scenario == "gains")
      $display("trim step at the first update with new gains: %.3f ppm", gain_change_step);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0 && ok) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  endtask

  // Watchdog
  longint watchdog_count = 0;

  always @(posedge clk) begin
    watchdog_count++;
    if (watchdog_limit > 0 && watchdog_count > watchdog_limit + 16) begin
      $display("TEST FAILED: watchdog");
      $fatal(1);
    end
  end

endmodule

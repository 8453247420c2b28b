// Network checks with the real detector beside them, against an integer model of NR and PN
`timescale 1ns / 1ps

module tb_net_check;
  import wtb_pkg::*;
  import wtb_seed_pkg::*;

  localparam int SLOT = 1024;
  localparam int TICK_LOW_W = SLOT_TICKS_LOG2 + SLOT_IDX_W;
  localparam int COMPARE_POSITION = 16;
  localparam longint SAT = (64'sd1 <<< 24) - 1;
  localparam longint NS_PER_S = 1_000_000_000;
  localparam longint FRAC_ONE = 64'sd1 <<< 32;
  localparam int EVENT_RING = 4096;

  int checks = 0;
  int errors = 0;
  longint watchdog_limit;
  string test_name;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 40) $display("ERROR k=%0d: %s", k, what);
    end
  endfunction

  // Clock, reset and tick count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint k = 0;
  int position;

  always #10 clk = !clk;

  always @(posedge clk) begin
    k <= k + 1;
    if (k > watchdog_limit) begin
      $display("TEST FAILED: cycle watchdog at %0d", k);
      $finish;
    end
  end

  assign position = int'(k % SLOT);

  // Units
  wtb_cfg_if cfg_if ();
  wtb_snap_if snap_if ();
  wtb_net_if net_if ();
  wtb_vote_if vote_if ();
  wtb_ref_stat_if stat_if ();

  logic det_eval;
  logic det_counted;
  logic inj_valid;
  logic inj_ready;
  logic [1:0] inj_check;
  logic inj_above;
  logic inj_negative;
  logic inj_done;
  logic inj_over;
  logic inj_under;
  logic inj_off_zero;

  wtb_detector u_detector (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg_if.dst),
      .snap            (snap_if.sink),
      .tick_count      (TICK_LOW_W'(k)),
      .set_reload      (1'b0),
      .stat            (stat_if.det),
      .fault_fast      (),
      .fault_slow      (),
      .fault_phase     (),
      .lost_sys        (),
      .sys_reset       (),
      .sys_reload      (),
      .eval            (det_eval),
      .counted         (det_counted),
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
      .inj_under       (),
      .inj_off_zero    ()
  );

  wtb_net_check dut (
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
      .inj_valid   (inj_valid),
      .inj_ready   (inj_ready),
      .inj_check   (inj_check),
      .inj_above   (inj_above),
      .inj_negative(inj_negative),
      .inj_done    (inj_done),
      .inj_over    (inj_over),
      .inj_under   (inj_under),
      .inj_off_zero(inj_off_zero)
  );

  // Sources: offsets in ppm against nominal, one tick is 20 ns of clk_ref
  real ppm_sys = 0.0;
  real ppm_ref = 0.0;
  real ppm_net = 0.0;
  int jitter_ns = 0;
  real sys_cycles = 0.0;
  real net_ns = 4.0e9;
  longint net_step = 0;

  // Stimulus switches, each for the boundary sample or tick it names
  bit drop_sample = 0;
  bit late_sample = 0;
  bit invalid_sample = 0;
  bit span_snapshot = 0;
  bit net_valid_level = 1;
  bit lost_level = 0;
  bit in_reset_level = 0;
  bit restart_level = 0;
  net_state_e state_level = NET_QUALIFY;

  // Per-tick events for the exclusion window
  bit event_ring[EVENT_RING];

  // Boundary records seen by the checks, by slot index
  typedef struct {
    bit seen;
    bit good;
    longint sec;
    longint nsec;
    longint count;
  } boundary_t;

  boundary_t boundary[longint];

  // Deliveries in flight
  longint sample_at = -1;
  tick_num_t sample_tick;
  net_time_t sample_time;
  bit sample_good;
  longint snap_at = -1;
  snap_t snap_word;

  // Sets: in force now, and of the slot that ends at the next boundary
  cfg_t cfg;
  cfg_t cfg_now;
  cfg_t set_slot;

  // Model state
  longint nr_frac;
  longint pn_frac;
  longint nr_devs[$];
  longint pn_devs[$];
  longint nr_phase;
  longint pn_phase;
  bit checks_pending;
  bit start_good;
  longint last_eval_tick;
  longint restart_tick;
  logic [7:0] over_hist[2][3];
  logic [7:0] under_hist[2][3];
  bit fault_m[2][3];
  longint value_m[2][3];
  bit over_on_m[2][3];
  bit counted_m;
  bit missing_m;
  bit det_counted_seen;

  // Statistics
  int evals = 0;
  int counted_evals = 0;
  int excluded_cause[string];
  int confirmations[2][3];
  int carries = 0;
  int saturations = 0;

  function automatic void model_reset();
    model_restart();
    for (int s = 0; s < 2; s++) begin
      for (int c = 0; c < 3; c++) begin
        over_hist[s][c] = '0;
        under_hist[s][c] = '0;
        fault_m[s][c] = 0;
        value_m[s][c] = 0;
        over_on_m[s][c] = 0;
      end
    end
    set_slot = cfg_reset();
    for (int i = 0; i < EVENT_RING; i++) event_ring[i] = 1;
  endfunction

  function automatic longint clamp(longint v);
    if (v > SAT) return SAT;
    if (v < -SAT) return -SAT;
    return v;
  endfunction

  function automatic longint window_sum(ref longint devs[$], input int win_log2);
    int n;
    longint sum;
    if (win_log2 < 10) win_log2 = 10;
    if (win_log2 > 16) win_log2 = 16;
    n   = 1 << (win_log2 - 10);
    sum = 0;
    for (int i = 0; i < n && i < devs.size(); i++) sum += devs[devs.size()-1-i];
    return sum;
  endfunction

  function automatic longint leaky(longint phase, longint dev, longint leak);
    longint p;
    p = phase + dev * 256;
    if (p > (64'sd1 <<< 39) - 1) p = (64'sd1 <<< 39) - 1;
    if (p < -(64'sd1 <<< 39)) p = -(64'sd1 <<< 39);
    if (p > leak) return p - leak;
    if (p < -leak) return p + leak;
    return 0;
  endfunction

  function automatic longint magnitude(longint v);
    return v < 0 ? -v : v;
  endfunction

  // N-of-M with hysteresis, the detector's rule
  function automatic void check_step(int series, int kind, longint v, int on, int off, int n,
                                     int m);
    bit over;
    bit under;
    logic [7:0] over_next;
    logic [7:0] under_next;
    int count;
    bit release_all;
    over = magnitude(v) > on;
    under = magnitude(v) < off;
    over_next = {over_hist[series][kind][6:0], over};
    under_next = {under_hist[series][kind][6:0], under};
    count = 0;
    release_all = 1;
    for (int i = 0; i < 8; i++) begin
      if (i < m) begin
        count += over_next[i];
        if (!under_next[i]) release_all = 0;
      end
    end
    if (!fault_m[series][kind]) fault_m[series][kind] = (n != 0) && (count >= n);
    else fault_m[series][kind] = !release_all;
    over_hist[series][kind]  = over_next;
    under_hist[series][kind] = under_next;
  endfunction

  function automatic bit in_window(longint from, longint to);
    for (longint t = from; t <= to; t++) begin
      if (t >= 0 && event_ring[t%EVENT_RING]) return 1;
    end
    return 0;
  endfunction

  function automatic void compensate(ref boundary_t b, input logic [NET_LAT_W-1:0] latency);
    b.nsec -= longint'(latency);
    if (b.nsec < 0) begin
      b.nsec += NS_PER_S;
      b.sec -= 1;
    end
  endfunction

  // One evaluation of the slot that ended at boundary tick b, done at tick b + 16
  task automatic model_eval(longint b);
    longint slot_now;
    boundary_t ends;
    boundary_t starts;
    bit usable;
    bit included;
    bit nr_included;
    string cause;
    longint dsec;
    longint dnsec;
    longint elapsed;
    longint nominal;
    logic [95:0] product;
    longint pn_int;
    longint nr;
    longint pn;
    longint measured;
    int on[3];
    int off[3];
    int n[3];
    int m[3];
    slot_now = b / SLOT;
    ends = boundary.exists(slot_now) ? boundary[slot_now] : '{0, 0, 0, 0, 0};
    starts = boundary.exists(slot_now - 1) ? boundary[slot_now-1] : '{0, 0, 0, 0, 0};

    // Compensated times, each with the latency in force from its boundary on
    compensate(ends, cfg_now.net_latency);
    compensate(starts, set_slot.net_latency);

    cause = "";
    if (!ends.seen) cause = "sample missing";
    else if (!ends.good) cause = "sample invalid";
    else if (restart_tick >= last_eval_tick) cause = "restart";
    else if (!start_good) cause = "start sample missing or invalid";
    else if (cfg_now.pri_inc != set_slot.pri_inc || cfg_now.sec_inc != set_slot.sec_inc ||
             cfg_now.net_latency != set_slot.net_latency)
      cause = "load";
    else if (in_window(b - SLOT, b + 12)) cause = "network event";
    // NR does not involve clk_sys, so a slot the detector leaves out still counts for it
    nr_included = cause == "";
    if (nr_included && !det_counted_seen) cause = "detector";
    included = cause == "";
    if (!included) excluded_cause[cause]++;
    missing_m = !ends.seen;
    counted_m = included;

    nr = 0;
    pn = 0;
    if (nr_included) begin
      dsec = ends.sec - starts.sec;
      dnsec = ends.nsec - starts.nsec;
      elapsed = dnsec;
      if (dsec == 1) begin
        elapsed += NS_PER_S;
        carries++;
      end
      nominal  = (longint'(set_slot.sec_inc) <<< 10) + nr_frac;
      measured = (ends.count - starts.count) & 64'hFFFF_FFFF;
      product  = 96'(measured) * 96'(set_slot.pri_inc) + 96'(pn_frac);
      pn_int   = longint'(product >> 32);
      nr_frac  = nominal & (FRAC_ONE - 1);
      if (included) pn_frac = longint'(product[31:0]);
      if (dsec > 1) begin
        nr = SAT;
        pn = -SAT;
      end else if (dsec < 0) begin
        nr = -SAT;
        pn = SAT;
      end else begin
        nr = clamp(elapsed - (nominal >>> 32));
        pn = clamp(pn_int - elapsed);
      end
      if (!included) pn = 0;
      if (magnitude(nr) == SAT || magnitude(pn) == SAT) saturations++;
    end
    start_good = ends.seen && ends.good;
    if (state_level == NET_OFF) start_good = 0;

    // Windows and phase since the last restart
    nr_devs.push_back(nr);
    pn_devs.push_back(pn);
    if (nr_devs.size() > 64) begin
      void'(nr_devs.pop_front());
      void'(pn_devs.pop_front());
    end
    nr_phase = leaky(nr_phase, nr, longint'(set_slot.net_phase_leak));
    pn_phase = leaky(pn_phase, pn, longint'(set_slot.net_phase_leak));
    value_m[0][0] = window_sum(nr_devs, int'(set_slot.det_fast_win));
    value_m[0][1] = window_sum(nr_devs, int'(set_slot.det_slow_win));
    value_m[0][2] = nr_phase >>> 8;
    value_m[1][0] = window_sum(pn_devs, int'(set_slot.det_fast_win));
    value_m[1][1] = window_sum(pn_devs, int'(set_slot.det_slow_win));
    value_m[1][2] = pn_phase >>> 8;

    // Checks; the first compare after a restart clears them instead
    on = '{int'(set_slot.net_fast_on), int'(set_slot.net_slow_on), int'(set_slot.net_phase_on)};
    off = '{int'(set_slot.net_fast_off), int'(set_slot.net_slow_off), int'(set_slot.net_phase_off)};
    n = '{int'(set_slot.det_fast_n), int'(set_slot.det_slow_n), int'(set_slot.det_phase_n)};
    m = '{int'(set_slot.det_fast_m), int'(set_slot.det_slow_m), int'(set_slot.det_phase_m)};
    for (int s = 0; s < 2; s++) begin
      for (int c = 0; c < 3; c++) begin
        over_on_m[s][c] = magnitude(value_m[s][c]) > on[c];
        if (checks_pending) begin
          over_hist[s][c]  = '0;
          under_hist[s][c] = '0;
          fault_m[s][c]    = 0;
        end else begin
          check_step(s, c, value_m[s][c], on[c], off[c], n[c], m[c]);
        end
      end
    end
    if (state_level != NET_OFF) checks_pending = 0;
    last_eval_tick = k;
  endtask

  // The model's restart, as the vote's restart or the off state clears the checks
  function automatic void model_restart();
    nr_frac = 0;
    pn_frac = 0;
    nr_devs.delete();
    pn_devs.delete();
    nr_phase = 0;
    pn_phase = 0;
    checks_pending = 1;
    start_good = 0;
    restart_tick = k;
    for (int s = 0; s < 2; s++) for (int c = 0; c < 3; c++) value_m[s][c] = 0;
  endfunction

  function automatic void compare_eval();
    string names[3] = '{"fast", "slow", "phase"};
    bit on_now;
    on_now = state_level != NET_OFF;
    check(vote_if.eval == on_now && det_eval, $sformatf(
          "eval %b with the detector's %b, off %b", vote_if.eval, det_eval, !on_now));
    for (int c = 0; c < 3; c++) begin
      check(longint'($signed(vote_if.nr_val[c])) == value_m[0][c], $sformatf(
            "NR %s %0d, model %0d", names[c], $signed(vote_if.nr_val[c]), value_m[0][c]));
      check(longint'($signed(vote_if.pn_val[c])) == value_m[1][c], $sformatf(
            "PN %s %0d, model %0d", names[c], $signed(vote_if.pn_val[c]), value_m[1][c]));
      check(vote_if.nr_conf[c] == (fault_m[0][c] && on_now), $sformatf(
            "NR %s confirmation %b, model %b", names[c], vote_if.nr_conf[c], fault_m[0][c]));
      check(vote_if.pn_conf[c] == (fault_m[1][c] && on_now), $sformatf(
            "PN %s confirmation %b, model %b", names[c], vote_if.pn_conf[c], fault_m[1][c]));
      check(vote_if.nr_over_on[c] == over_on_m[0][c] && vote_if.pn_over_on[c] == over_on_m[1][c],
            $sformatf("%s over ON", names[c]));
      check(
          stat_if.net_nr_val[c] == vote_if.nr_val[c] && stat_if.net_pn_val[c] == vote_if.pn_val[c],
          "status values equal the vote's");
      confirmations[0][c] += vote_if.nr_conf[c];
      confirmations[1][c] += vote_if.pn_conf[c];
    end
    check(vote_if.slot_counted == counted_m, $sformatf(
          "slot counted %b, model %b", vote_if.slot_counted, counted_m));
    check(vote_if.sample_missing == missing_m, "sample missing");
    evals++;
    counted_evals += counted_m;
  endfunction

  // Per tick: sources, deliveries, model and comparison
  initial begin
    real tick_ns;
    longint t;
    void'(reseed_process("ticks", 1));
    forever begin
      @(negedge clk);
      snap_if.snap_valid = 1'b0;
      snap_if.act_code = ACT_CODE_W'(k);
      net_if.sample_valid = 1'b0;
      net_if.net_valid = net_valid_level;
      net_if.lost = lost_level;
      net_if.in_reset = in_reset_level;
      vote_if.restart = restart_level;
      vote_if.state = state_level;
      event_ring[k%EVENT_RING] = !net_valid_level || lost_level || in_reset_level;

      if (!rst_n) begin
        model_reset();
        sample_at = -1;
        snap_at   = -1;
      end else begin
        if (restart_level || state_level == NET_OFF) model_restart();

        // Samples of this tick, the boundary ones with the switches applied
        if (k % 16 == 0) begin
          t = longint'(net_ns) + longint'($urandom_range(0, 2 * jitter_ns)) - jitter_ns;
          sample_tick = tick_num_t'(k);
          sample_time.sec = NET_SEC_W'(t / NS_PER_S);
          sample_time.nsec = NET_NSEC_W'(t % NS_PER_S);
          sample_good = net_valid_level;
          sample_at = k + longint'($urandom_range(2, 8));
          snap_word = '0;
          snap_word.tick = tick_num_t'(k);
          snap_word.sys_count = SYS_CNT_W'(longint'(sys_cycles));
          snap_at = k + longint'($urandom_range(2, 9));
          if (k % SLOT == 0) begin
            if (invalid_sample) sample_good = 0;
            if (late_sample) sample_at = k + 13;
            if (span_snapshot) snap_word.span = 1'b1;
            boundary[k/SLOT] = '{
                !drop_sample && !late_sample,
                sample_good,
                t / NS_PER_S,
                t % NS_PER_S,
                longint'(snap_word.sys_count)
            };
            if (drop_sample) sample_at = -1;
            if (boundary.exists(k / SLOT - 8)) boundary.delete(k / SLOT - 8);
          end
        end
        if (k == sample_at) begin
          net_if.sample_valid = 1'b1;
          net_if.sample_tick = sample_tick;
          net_if.sample_time = sample_time;
          net_if.sample_net_valid = sample_good;
        end
        if (k == snap_at) begin
          snap_if.snap_valid = 1'b1;
          snap_if.snap = snap_word;
        end

        if (position == SLOT - 1) set_slot = cfg_now;
        if (position == 13) det_counted_seen = det_counted;
        if (position == COMPARE_POSITION) begin
          model_eval(k - COMPARE_POSITION);
          compare_eval();
        end else begin
          check(!vote_if.eval, "evaluation away from its position");
        end
      end

      // Advance the sources by one tick of clk_ref
      tick_ns = 20.0 / (1.0 + ppm_ref * 1.0e-6);
      sys_cycles += tick_ns * 0.36 * (1.0 + ppm_sys * 1.0e-6);
      net_ns += tick_ns * (1.0 + ppm_net * 1.0e-6) + real'(net_step);
      net_step = 0;
    end
  end

  // Configuration, changed at a slot boundary as the loads come
  task automatic load(cfg_t c);
    while (position != 0) @(negedge clk);
    cfg = c;
    cfg_now = c;
    cfg_if.active = c;
    cfg_if.load = 1'b1;
    @(negedge clk);
    cfg_if.load = 1'b0;
  endtask

  task automatic wait_position(int p);
    @(negedge clk);
    while (position != p) @(negedge clk);
  endtask

  task automatic wait_slots(int n);
    repeat (n * SLOT) @(negedge clk);
  endtask

  task automatic ref_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // One boundary switch for the next boundary only
  task automatic at_next_boundary(ref bit switch_bit);
    wait_position(SLOT - 2);
    switch_bit = 1;
    wait_position(1);
    switch_bit = 0;
  endtask

  task automatic event_pulse(ref bit level, input int ticks);
    wait_position($urandom_range(100, 900));
    level = !level;
    repeat (ticks) @(negedge clk);
    level = !level;
  endtask

  task automatic restart_pulse();
    wait_position($urandom_range(100, 800));
    restart_level = 1;
    repeat ($urandom_range(1, 50)) @(negedge clk);
    restart_level = 0;
  endtask

  function automatic cfg_t odd_increments(cfg_t c);
    c.pri_inc = PRI_INC_RESET + inc_t'($urandom_range(0, 4000)) - inc_t'(2000);
    c.sec_inc = SEC_INC_RESET + inc_t'($urandom_range(0, 4000)) - inc_t'(2000);
    return c;
  endfunction

  longint net_step_list[] = '{
      64'sd2_500_000_000,
      -64'sd1_200_000_000,
      64'sd1_200_000_000,
      -64'sd300_000_000,
      64'sd30_000
  };
  string exclusion_causes[] = '{
      "sample missing",
      "sample invalid",
      "restart",
      "start sample missing or invalid",
      "load",
      "network event",
      "detector"
  };

  // Directed slot arithmetic and every cause of exclusion
  task automatic test_directed();
    ppm_sys = 37.0;
    ppm_ref = -12.0;
    ppm_net = 55.0;
    jitter_ns = 8;
    net_ns = 5.0e9 - 3.0 * 20480.0;
    wait_slots(12);
    check(carries > 0, "a slot across a second was evaluated");
    repeat (2) begin
      at_next_boundary(drop_sample);
      at_next_boundary(late_sample);
      at_next_boundary(invalid_sample);
      at_next_boundary(span_snapshot);
      wait_slots(4);
      event_pulse(net_valid_level, 3);
      wait_slots(2);
      event_pulse(lost_level, 1);
      wait_slots(2);
      event_pulse(in_reset_level, 2);
      wait_slots(2);
      restart_pulse();
      wait_slots(2);
    end

    // Increments and latency changed at loads, fractions carried
    for (int i = 0; i < 6; i++) begin
      load(odd_increments(cfg));
      wait_slots(3);
    end
    cfg.net_latency = 16'd777;
    load(cfg);
    wait_slots(3);
    cfg.net_latency = 16'd0;
    load(cfg);
    wait_slots(3);

    // Network time steps with net_valid high: beyond a second, backwards, and inside a second
    foreach (net_step_list[i]) begin
      wait_position(500);
      net_step = net_step_list[i];
      wait_slots(3);
    end
    $display("RESULT %0d slots across a second, %0d saturated slots", carries, saturations);
    check(saturations >= 4, $sformatf("%0d saturated slots", saturations));
    foreach (excluded_cause[cause])
      $display("RESULT excluded by %s: %0d", cause, excluded_cause[cause]);
    foreach (exclusion_causes[i]) begin
      check(excluded_cause.exists(exclusion_causes[i]), {"no slot excluded by ", exclusion_causes[i]
            });
    end
  endtask

  // A rate fault on one source until the expected check confirms, then released
  task automatic fault_case(string what, int series, real ppm, int kind, int bound_slots);
    int slots;
    bit seen;
    ppm_sys = 0.0;
    ppm_ref = 0.0;
    ppm_net = 0.0;
    if (series == 0) ppm_ref = -ppm;
    else ppm_sys = ppm;
    slots = 0;
    seen  = 0;
    while (slots < bound_slots && !seen) begin
      wait_position(COMPARE_POSITION + 1);
      seen = series == 0 ? vote_if.nr_conf[kind] : vote_if.pn_conf[kind];
      slots++;
    end
    check(seen, $sformatf(
          "%s: kind %0d of series %0d confirmed within %0d slots", what, kind, series, bound_slots
          ));
    $display("RESULT %s confirmed after %0d slots", what, slots);
    ppm_sys = 0.0;
    ppm_ref = 0.0;
    slots   = 0;
    while (slots < 200 && (vote_if.nr_conf != '0 || vote_if.pn_conf != '0)) begin
      wait_position(COMPARE_POSITION + 1);
      slots++;
    end
    check(vote_if.nr_conf == '0 && vote_if.pn_conf == '0, $sformatf("%s released", what));
    $display("RESULT %s released after %0d slots", what, slots);
  endtask

  task automatic test_confirm();
    jitter_ns = 4;
    wait_slots(4);
    for (int series = 0; series < 2; series++) begin
      for (int sign = -1; sign <= 1; sign += 2) begin
        fault_case($sformatf("%s 0.5%% %s fast", series ? "PN" : "NR", sign > 0 ? "+" : "-"),
                   series, sign * 5000.0, KIND_FAST, 8);
        fault_case($sformatf("%s 0.5%% %s phase", series ? "PN" : "NR", sign > 0 ? "+" : "-"),
                   series, sign * 5000.0, KIND_PHASE, 12);
        fault_case($sformatf("%s 300 ppm %s slow", series ? "PN" : "NR", sign > 0 ? "+" : "-"),
                   series, sign * 300.0, KIND_SLOW, 128);
      end
    end
  endtask

  // N-of-M and hysteresis with random settings, faults on and off at random
  task automatic test_hysteresis();
    jitter_ns = 8;
    for (int i = 0; i < 10; i++) begin
      cfg.det_fast_m = NOFM_W'($urandom_range(1, 8));
      cfg.det_fast_n = NOFM_W'($urandom_range(0, int'(cfg.det_fast_m)));
      cfg.det_phase_m = NOFM_W'($urandom_range(1, 8));
      cfg.det_phase_n = NOFM_W'($urandom_range(1, int'(cfg.det_phase_m)));
      cfg.det_fast_win = WIN_W'($urandom_range(9, 17));
      cfg.net_fast_on = NET_THR_W'($urandom_range(40, 300));
      cfg.net_fast_off = NET_THR_W'($urandom_range(0, int'(cfg.net_fast_on) - 1));
      cfg.net_phase_leak = 16'($urandom_range(0, 4000));
      load(cfg);
      for (int j = 0; j < 6; j++) begin
        ppm_net = real'($urandom_range(0, 12000)) - 6000.0;
        ppm_sys = real'($urandom_range(0, 400)) - 200.0;
        wait_slots($urandom_range(1, 5));
      end
    end
    ppm_net = 0.0;
    ppm_sys = 0.0;
    cfg = cfg_reset();
    load(cfg);
    wait_slots(4);
    for (int c = 0; c < 3; c++) begin
      $display("RESULT confirmations kind %0d: NR %0d, PN %0d", c, confirmations[0][c],
               confirmations[1][c]);
    end
    check(confirmations[0][0] > 0 && confirmations[0][2] > 0, "fast and phase confirmations seen");
  endtask

  // Restart and the off state in the middle of confirmations
  task automatic test_restart();
    jitter_ns = 8;
    ppm_net   = 5000.0;
    for (int i = 0; i < 8; i++) begin
      wait_slots($urandom_range(2, 8));
      restart_pulse();
      if (i % 3 == 2) begin
        wait_position($urandom_range(100, 800));
        state_level = NET_OFF;
        wait_slots($urandom_range(1, 3));
        wait_position($urandom_range(100, 800));
        state_level = NET_QUALIFY;
      end
    end
    wait_slots(6);
    check(confirmations[0][0] > 0, "confirmations between restarts");
  endtask

  // All three sources in tolerance with jitter: the phase checks never confirm
  task automatic test_tolerance();
    int slots;
    int phase_confirmations;
    real offsets[3];
    jitter_ns = 8;
    slots = 0;
    for (int combo = 0; combo < 8; combo++) begin
      offsets = '{
          (combo & 1) ? 100.0 : -100.0,
          (combo & 2) ? 100.0 : -100.0,
          (combo & 4) ? 100.0 : -100.0
      };
      ppm_sys = offsets[0];
      ppm_ref = offsets[1];
      ppm_net = offsets[2];
      wait_slots(250);
      slots += 250;
    end
    phase_confirmations = confirmations[0][2] + confirmations[1][2];
    $display("RESULT sources at +-100 ppm with 8 ns jitter: %0d phase confirmations in %0d slots",
             phase_confirmations, slots);
    $display("RESULT same runs: fast %0d, slow %0d confirmed evaluations",
             confirmations[0][0] + confirmations[1][0], confirmations[0][1] + confirmations[1][1]);
    check(phase_confirmations == 0, "no phase confirmation with the sources in tolerance");

    // Every pair of sources within 100 ppm: no check of any kind confirms
    for (int combo = 0; combo < 8; combo++) begin
      ppm_sys = (combo & 1) ? 50.0 : -50.0;
      ppm_ref = (combo & 2) ? 50.0 : -50.0;
      ppm_net = (combo & 4) ? 50.0 : -50.0;
      wait_slots(100);
      for (int series = 0; series < 2; series++) begin
        for (int kind = 0; kind < 3; kind++) confirmations[series][kind] = 0;
      end
      wait_slots(100);
      for (int series = 0; series < 2; series++) begin
        for (int kind = 0; kind < 3; kind++) begin
          check(confirmations[series][kind] == 0, $sformatf(
                "sources at %0.0f %0.0f %0.0f ppm: series %0d kind %0d confirmed",
                ppm_sys,
                ppm_ref,
                ppm_net,
                series,
                kind
                ));
        end
      end
    end
    $display("RESULT sources within 100 ppm of each other: no confirmation in 800 slots");
  endtask

  // One self-test injection, answer checked against the thresholds of the slot
  task automatic inject_once();
    bit above;
    bit negative;
    logic [1:0] kind;
    int on;
    int off;
    longint mag;
    bit over;
    bit under;
    kind = 2'($urandom_range(0, 3));
    above = $urandom_range(0, 1);
    negative = $urandom_range(0, 1);
    @(negedge clk);
    inj_valid = 1'b1;
    inj_check = kind;
    inj_above = above;
    inj_negative = negative;
    while (!inj_ready) @(negedge clk);
    @(negedge clk);
    inj_valid = 1'b0;
    on = kind == 1 ? int'(set_slot.net_slow_on) : kind == 2 ? int'(set_slot.net_phase_on) :
        int'(set_slot.net_fast_on);
    off = kind == 1 ? int'(set_slot.net_slow_off) : kind == 2 ? int'(set_slot.net_phase_off) :
        int'(set_slot.net_fast_off);
    mag = above ? on + 1 : (off > 0 ? off - 1 : 0);
    over = kind != 3 && mag > on;
    under = kind != 3 && mag < off;
    check(inj_done && inj_over == over && inj_under == under && inj_off_zero == (off == 0),
          $sformatf(
          "injection kind %0d above %b: answer %b %b %b, model %b %b",
          kind,
          above,
          inj_done,
          inj_over,
          inj_under,
          over,
          under
          ));
  endtask

  // Self-test injections above and below for every kind, at every cycle of a slot stretch
  task automatic test_selftest();
    int   answers;
    cfg_t c;
    answers = 0;
    for (int i = 0; i < 400; i++) begin
      if (i % 40 == 0) begin
        c = cfg;
        c.net_fast_on = NET_THR_W'($urandom_range(1, 65535));
        c.net_fast_off = NET_THR_W'($urandom_range(0, int'(c.net_fast_on) - 1));
        c.net_slow_on = NET_THR_W'($urandom_range(1, 65535));
        c.net_slow_off = ($urandom_range(0, 2) == 0) ? '0 :
            NET_THR_W'($urandom_range(0, int'(c.net_slow_on) - 1));
        c.net_phase_on = NET_THR_W'($urandom_range(1, 65535));
        c.net_phase_off = NET_THR_W'($urandom_range(0, int'(c.net_phase_on) - 1));
        load(c);
        wait_position(2);
      end
      if (i % 40 == 20) wait_position(10);
      inject_once();
      answers++;
      repeat ($urandom_range(0, 3)) @(negedge clk);
    end
    $display("RESULT %0d injections answered", answers);
  endtask

  // Everything at random, with clk_ref resets, from a random register state
  task automatic test_random();
    for (int i = 0; i < 40; i++) begin
      case ($urandom_range(
          0, 10
      ))
        0: at_next_boundary(drop_sample);
        1: at_next_boundary(invalid_sample);
        2: event_pulse(net_valid_level, $urandom_range(1, 40));
        3: restart_pulse();
        4: load(odd_increments(cfg));
        5: begin
          ppm_net = real'($urandom_range(0, 12000)) - 6000.0;
          ppm_sys = real'($urandom_range(0, 12000)) - 6000.0;
        end
        6: begin
          wait_position($urandom_range(0, SLOT - 1));
          ref_reset();
        end
        7: at_next_boundary(span_snapshot);
        8: begin
          wait_position($urandom_range(0, SLOT - 1));
          inject_once();
        end
        default: wait_slots(2);
      endcase
      wait_slots($urandom_range(1, 4));
    end
  endtask

  initial begin
    void'(reseed_process("test", 0));
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 2_000_000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    cfg = cfg_reset();
    cfg.net_enable = 1'b1;
    cfg_now = cfg;
    cfg_if.active = cfg;
    cfg_if.load = 1'b0;
    inj_valid = 1'b0;
    inj_check = '0;
    inj_above = 1'b0;
    inj_negative = 1'b0;
    snap_if.ref_gap = 1'b0;
    snap_if.sys_in_reset = 1'b0;
    snap_if.sys_faults = '0;
    snap_if.snap = '0;
    net_if.sample_tick = '0;
    net_if.sample_time = '0;
    net_if.sample_net_valid = 1'b0;
    model_reset();
    ref_reset();
    wait_slots(6);
    case (test_name)
      "directed": test_directed();
      "confirm": test_confirm();
      "hysteresis": test_hysteresis();
      "restart": test_restart();
      "tolerance": test_tolerance();
      "selftest": test_selftest();
      "random": test_random();
      default: check(0, {"unknown test ", test_name});
    endcase
    wait_slots(2);
    $display("%0d evaluations, %0d counted, %0d checks, %0d errors", evals, counted_evals, checks,
             errors);
    check(evals > 0 && counted_evals > 0, "evaluations with counted slots ran");
    if (errors == 0) $display("TEST PASSED: net_check_%s", test_name);
    else $display("TEST FAILED: net_check_%s", test_name);
    $finish;
  end

endmodule

// Blame and false-blame statistics of the vote: detector, network check and vote in clk_ref
`timescale 1ns / 1ps

module tb_vote_stats;
  import wtb_pkg::*;
  import det_tb_pkg::det_rng;
  import vote_stats_pkg::*;

  localparam int unsigned TICK_LOW_W = SLOT_TICKS_LOG2 + SLOT_IDX_W;
  localparam longint SLOT = 1024;
  localparam longint SNAP_TICKS = 16;

  localparam real HEALTHY_HALF_SPAN_PPM = 50.0;
  localparam real BLAMED_RATIO_MIN = 0.99;
  localparam real FALSE_BLAMES_PER_WINDOW = 1.0e-4;

  // The admission needs one slow window of calm evaluations after the restart
  localparam int ADMIT_LIMIT_SLOTS = 200;
  localparam int ENABLE_SLOT = 2;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #10 clk = ~clk;

  // DUT
  wtb_cfg_if cfg ();
  wtb_snap_if snap ();
  wtb_net_if net ();
  wtb_vote_if check ();
  wtb_ref_stat_if stat ();

  logic [TICK_LOW_W-1:0] tick_count;
  logic set_reload;
  logic det_fast;
  logic det_slow;
  logic det_phase;
  logic det_eval;
  logic det_counted;
  logic fault_fast;
  logic fault_slow;
  logic fault_phase;
  logic fault_band;
  logic ref_outlier;
  logic net_outlier;
  logic net_lost;
  logic sec_distrusted;
  logic pri_blamed;
  logic excursion_tgl_out;
  logic vote_valid;
  net_state_e net_state;

  wtb_detector detector (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .snap            (snap),
      .tick_count      (tick_count),
      .set_reload      (set_reload),
      .stat            (stat),
      .fault_fast      (det_fast),
      .fault_slow      (det_slow),
      .fault_phase     (det_phase),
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

  wtb_net_check net_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .snap        (snap),
      .net         (net),
      .tick_count  (tick_count),
      .det_counted (det_counted),
      .set_reload  (set_reload),
      .vote        (check),
      .stat        (stat),
      .inj_valid   (1'b0),
      .inj_ready   (),
      .inj_check   (2'd0),
      .inj_above   (1'b0),
      .inj_negative(1'b0),
      .inj_done    (),
      .inj_over    (),
      .inj_under   (),
      .inj_off_zero()
  );

  // The cross-check is modelled by the band model, which is held clear outside the band runs
  logic xc_band;

  wtb_vote vote (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .set_reload       (set_reload),
      .net_state_kept   (NET_OFF),
      .net              (net),
      .check            (check),
      .det_fast         (det_fast),
      .det_slow         (det_slow),
      .det_phase        (det_phase),
      .xc_band          (xc_band),
      .excursion_tgl_in (1'b0),
      .fault_fast       (fault_fast),
      .fault_slow       (fault_slow),
      .fault_phase      (fault_phase),
      .fault_band       (fault_band),
      .ref_outlier      (ref_outlier),
      .net_outlier      (net_outlier),
      .net_lost         (net_lost),
      .sec_distrusted   (sec_distrusted),
      .pri_blamed       (pri_blamed),
      .excursion_tgl_out(excursion_tgl_out),
      .vote_valid       (vote_valid),
      .net_state        (net_state),
      .stat             (stat)
  );

  // Testbench state
  det_rng rng;
  vote_clocks clocks;
  band_model band;
  bit band_enabled;
  longint k;
  longint cycles;
  longint max_cycles;
  longint sys_count_base;
  int errors;
  int checks;

  cfg_t cfg_run;
  cfg_t cfg_pending;
  bit load_pending;
  bit reload_pending;

  logic [ACT_CODE_W-1:0] act_meta;
  bit snap_pending;
  longint snap_at;
  snap_t snap_next;
  bit sample_pending;
  longint sample_at;
  tick_num_t sample_tick_next;
  net_time_t sample_time_next;

  // Blame monitor: tick of the first rise of each outcome since the last clear, -1 if none
  longint first_primary;
  longint first_reference;
  longint first_network;
  longint first_lost;
  longint evaluations;
  longint admitted_evaluations;
  longint primary_rises;
  longint reference_rises;
  longint network_rises;
  longint lost_rises;
  longint admission_exits;
  bit primary_prev;
  int nr_at_primary[NET_KINDS];
  int pn_at_primary[NET_KINDS];
  bit reference_prev;
  bit network_prev;
  bit lost_prev;
  bit admitted_prev;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR %0t k=%0d: %s", $time, k, what);
  endfunction

  function automatic void check_that(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic longint since(longint at, longint onset);
    return (at < 0) ? -1 : at - onset;
  endfunction

  function automatic bit primary_blamed_now();
    return fault_fast || fault_slow || fault_phase || fault_band;
  endfunction

  function automatic void clear_watch();
    first_primary = -1;
    first_reference = -1;
    first_network = -1;
    first_lost = -1;
  endfunction

  // Outcomes of the cycle that ends at this edge
  task automatic monitor();
    bit primary_now;
    primary_now = primary_blamed_now();
    if (primary_now && !primary_prev) begin
      primary_rises++;
      if (first_primary < 0) begin
        first_primary = k;
        for (int i = 0; i < NET_KINDS; i++) begin
          nr_at_primary[i] = $signed(check.nr_val[i]);
          pn_at_primary[i] = $signed(check.pn_val[i]);
        end
      end
    end
    if (ref_outlier && !reference_prev) begin
      reference_rises++;
      if (first_reference < 0) first_reference = k;
    end
    if (net_outlier && !network_prev) begin
      network_rises++;
      if (first_network < 0) first_network = k;
    end
    if (net_lost && !lost_prev) begin
      lost_rises++;
      if (first_lost < 0) first_lost = k;
    end
    if (admitted_prev && net_state != NET_ADMITTED) admission_exits++;
    if (det_eval) begin
      evaluations++;
      if (net_state == NET_ADMITTED) admitted_evaluations++;
    end
    primary_prev = primary_now;
    reference_prev = ref_outlier;
    network_prev = net_outlier;
    lost_prev = net_lost;
    admitted_prev = net_state == NET_ADMITTED;
  endtask

  always @(posedge clk) begin
    int in_slot;

    cycles++;
    if (cycles > max_cycles) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog after %0d cycles", cycles);
    end
    if (rst_n) monitor();

    // Next tick
    clocks.tick();
    k = rst_n ? k + 1 : 0;
    in_slot = int'(k % SLOT);
    tick_count <= TICK_LOW_W'(k);

    // Cross-check band
    if (band_enabled && rst_n) begin
      band.tick(TICK_NS * (clocks.rate(SRC_SYS) / clocks.rate(SRC_REF) - 1.0));
      if (k % SNAP_TICKS == 0) band.pair(rng);
      if (in_slot == 0) band.slot();
    end
    xc_band <= band_enabled && band.level;

    // Activity code through the two flops of its synchronizer
    act_meta <= clocks.pair.act_raw();
    snap.act_code <= act_meta;

    // Snapshot and network sample of every 16th tick, each delivered a few cycles later
    if (!rst_n) begin
      snap_pending   = 0;
      sample_pending = 0;
    end else if (k % SNAP_TICKS == 0) begin
      snap_next = '0;
      snap_next.tick = tick_num_t'(k);
      snap_next.sys_count = SYS_CNT_W'(clocks.pair.observe(rng) + sys_count_base);
      snap_at = k + longint'(rng.range(3, 5));
      snap_pending = 1;
      sample_tick_next = tick_num_t'(k);
      sample_time_next = clocks.net_capture(rng);
      sample_at = k + longint'(rng.range(4, 8));
      sample_pending = 1;
    end
    snap.snap_valid <= 1'b0;
    if (snap_pending && k == snap_at) begin
      snap.snap_valid <= 1'b1;
      snap.snap <= snap_next;
      snap_pending = 0;
    end
    net.sample_valid <= 1'b0;
    if (sample_pending && k == sample_at) begin
      net.sample_valid <= 1'b1;
      net.sample_tick <= sample_tick_next;
      net.sample_time <= sample_time_next;
      net.sample_net_valid <= 1'b1;
      sample_pending = 0;
    end

    // The copy takes its set on the first edge out of reset, as the clk_ref set copy does
    set_reload <= 1'b0;
    if (rst_n && reload_pending) begin
      cfg.active <= cfg_run;
      set_reload <= 1'b1;
      reload_pending = 0;
    end

    // Loads at slot boundaries
    cfg.load <= 1'b0;
    if (rst_n && in_slot == 0 && load_pending) begin
      cfg_run = cfg_pending;
      cfg.active <= cfg_pending;
      cfg.load   <= 1'b1;
      load_pending = 0;
    end
  end

  task automatic wait_until_tick(longint target);
    if (target - k > 2) #(real'(target - k - 2) * 20.0);
    while (k < target) @(negedge clk);
  endtask

  task automatic schedule_load(cfg_t c);
    cfg_pending  = c;
    load_pending = 1;
  endtask

  // Reset of clk_ref with the network input disabled, then a load that enables it. Returns
  // once the vote has admitted the network source, or with admitted = 0 after the limit.
  task automatic start_run(output bit admitted);
    cfg_t c;
    @(negedge clk);
    rst_n = 1'b0;
    c = cfg_reset();
    c.net_enable = 1'b0;
    cfg_run = c;
    cfg.active = c;
    load_pending = 0;
    reload_pending = 1;
    clocks.restart(rng);
    sys_count_base = longint'(rng.next() & 64'hFFFF_FFFF);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    primary_prev = 0;
    reference_prev = 0;
    network_prev = 0;
    lost_prev = 0;
    admitted_prev = 0;
    clear_watch();

    wait_until_tick(ENABLE_SLOT * SLOT - 100);
    c.net_enable = 1'b1;
    schedule_load(c);
    wait_until_tick(ENABLE_SLOT * SLOT + 2);
    check_that(net_state == NET_QUALIFY, $sformatf(
               "state %s after the enabling load", net_state.name()));
    while (net_state != NET_ADMITTED && k < longint'(ADMIT_LIMIT_SLOTS) * SLOT) begin
      wait_until_tick(k + SLOT);
    end
    admitted = net_state == NET_ADMITTED;
    check_that(admitted, $sformatf(
               "network source not admitted after %0d slots, state %s", k / SLOT, net_state.name()
               ));
  endtask

  task automatic healthy_start(output bit admitted);
    for (int i = 0; i < SOURCES; i++) begin
      clocks.set_ppm(source_e'(i), draw_healthy_ppm(rng, HEALTHY_HALF_SPAN_PPM));
    end
    start_run(admitted);
  endtask

  // Network values against the clock model. Over the fast window NR is the network time against
  // 1,024 nominal ticks and PN the sys count at the nominal period against the network time,
  // and the window ends carry one clk_net period of sample noise each.
  task automatic check_values();
    real window_ns;
    real nr_expected;
    real pn_expected;
    real nr_seen;
    real pn_seen;
    window_ns = real'(1 << (int'(cfg_run.det_fast_win) - 10)) * real'(SLOT) * TICK_NS;
    nr_expected = window_ns * clocks.relative_ppm(SRC_NET, SRC_REF) * 1.0e-6;
    pn_expected = window_ns * clocks.relative_ppm(SRC_SYS, SRC_NET) * 1.0e-6;
    nr_seen = real'($signed(check.nr_val[KIND_FAST]));
    pn_seen = real'($signed(check.pn_val[KIND_FAST]));
    check_that(magnitude(nr_seen - nr_expected) <= 3.0 * clocks.net_period_ns, $sformatf(
               "fast NR %0.1f ns, clocks give %0.1f ns", nr_seen, nr_expected));
    check_that(magnitude(pn_seen - pn_expected) <= 3.0 * clocks.net_period_ns, $sformatf(
               "fast PN %0.1f ns, clocks give %0.1f ns", pn_seen, pn_expected));
  endtask

  // One injection: healthy offsets, admission, then a rate step of one source at a random
  // slot position. The step takes the source to the fault offset from nominal, so it lies
  // within 50 ppm of the fault offset from each healthy source.
  task automatic injection_run(source_e source, real fault_ppm, longint bound, output bit blamed,
                               output longint latency);
    bit admitted;
    longint onset;
    longint expected_first;
    bit wrong;
    real before_ppm;
    healthy_start(admitted);
    blamed  = 0;
    latency = -1;
    if (!admitted) return;
    wait_until_tick((k / SLOT + 1) * SLOT + 100);
    check_values();

    onset = (k / SLOT + 1) * SLOT + longint'(rng.range(0, SLOT - 1));
    wait_until_tick(onset);
    check_that(first_primary < 0 && first_reference < 0 && first_network < 0 && first_lost < 0,
               "no blame or network loss before the onset");
    clear_watch();
    before_ppm = clocks.ppm[source];
    clocks.set_ppm(source, fault_ppm);

    // Watch to the bound and four slots more, so a late or wrong blame is seen as well
    wait_until_tick(onset + bound + 4 * SLOT);
    case (source)
      SRC_SYS: begin
        expected_first = first_primary;
        wrong = first_reference >= 0 || first_network >= 0;
      end
      SRC_REF: begin
        expected_first = first_reference;
        wrong = first_primary >= 0 || first_network >= 0;
      end
      default: begin
        expected_first = first_network;
        wrong = first_primary >= 0 || first_reference >= 0;
      end
    endcase
    check_that(first_lost < 0, "no network loss from a rate step");
    if (expected_first >= 0) latency = expected_first - onset;
    blamed = !wrong && latency >= 0 && latency <= bound;
    if (!blamed) begin
      $display(
          "INFO %s from %0.1f to %0.0f ppm (sys %0.1f, ref %0.1f, net %0.1f ppm after the step): latency %0d, first primary %0d, reference %0d, network %0d ticks after the onset",
          source_name(source), before_ppm, fault_ppm, clocks.ppm[SRC_SYS], clocks.ppm[SRC_REF],
          clocks.ppm[SRC_NET], latency, since(first_primary, onset), since(first_reference, onset),
          since(first_network, onset));
      if (first_primary >= 0) begin
        $display(
            "INFO   NR and PN at the primary blame: fast %0d %0d, slow %0d %0d, phase %0d %0d ns",
            nr_at_primary[KIND_FAST], pn_at_primary[KIND_FAST], nr_at_primary[KIND_SLOW],
            pn_at_primary[KIND_SLOW], nr_at_primary[KIND_PHASE], pn_at_primary[KIND_PHASE]);
      end
    end
  endtask

  // Blame targets, round robin over source, size and sign of the step
  int runs[SOURCES][FAULT_KINDS];
  int hits[SOURCES][FAULT_KINDS];
  longint worst[SOURCES][FAULT_KINDS];

  task automatic blame_runs(int injections);
    bit blamed;
    longint latency;
    int kind;
    source_e source;
    real magnitude;
    real ratio;
    bit met;
    string blame_name[SOURCES];
    blame_name[SRC_SYS] = "primary, fault 3 to 5";
    blame_name[SRC_REF] = "reference, fault 26";
    blame_name[SRC_NET] = "network, fault 27";
    runs = '{default: 0};
    hits = '{default: 0};
    worst = '{default: 0};
    $display(
        "RESULT blame: healthy sources within +-%0.0f ppm of nominal, half of them at a corner; the faulty one steps to +-0.5%% or +-300 ppm from nominal at a random slot position",
        HEALTHY_HALF_SPAN_PPM);

    for (int i = 0; i < injections; i++) begin
      source = source_e'(i % SOURCES);
      kind = (i / SOURCES) % FAULT_KINDS;
      magnitude = fault_ppm_of(kind);
      if (((i / (FAULT_KINDS * SOURCES)) % 2) != 0) magnitude = -magnitude;
      injection_run(source, magnitude, bound_ticks_of(kind), blamed, latency);
      runs[source][kind]++;
      hits[source][kind] += blamed;
      if (blamed && latency > worst[source][kind]) worst[source][kind] = latency;
    end

    for (int s = 0; s < SOURCES; s++) begin
      for (int j = 0; j < FAULT_KINDS; j++) begin
        ratio = (runs[s][j] > 0) ? real'(hits[s][j]) / real'(runs[s][j]) : 0.0;
        met   = runs[s][j] > 0 && ratio >= BLAMED_RATIO_MIN;
        check_that(met, $sformatf("%s %s blame target", source_name(source_e'(s)), fault_name_of(j)
                   ));
        $display(
            "TARGET blame %s %s: %0d of %0d steps blamed on the %s within %0d ticks (%.2f%%, requirement >= 99%%), worst %0d ticks (%.2f us) %s",
            source_name(source_e'(s)), fault_name_of(j), hits[s][j], runs[s][j], blame_name[s],
            bound_ticks_of(j), ratio * 100.0, worst[s][j], real'(worst[s][j]) * TICK_NS / 1000.0,
            met ? "MET" : "MISSED");
      end
    end
  endtask

  // Move runs: a clk_ref step opens episodes blamed on the reference, clk_ref goes back to its
  // healthy rate, and within one slot, while an episode is still blamed on the reference, clk_sys
  // steps so that its slot deviations have the same sign. The blame must move to the primary
  // within the bound of the clk_sys step, and the secondary be trusted again by the end of the
  // watch. A tail run leaves out the clk_sys step, and its episodes must end on the reference.
  // Outcome 1 right, 0 wrong, -1 no episode blamed on the reference at the clk_sys onset.
  task automatic move_run(real fault_ppm, longint bound, bit with_sys, output int outcome,
                          output longint latency);
    bit admitted;
    longint onset;
    longint limit;
    real ref_healthy;
    healthy_start(admitted);
    outcome = -1;
    latency = -1;
    if (!admitted) return;

    wait_until_tick((k / SLOT + 1) * SLOT + longint'(rng.range(0, SLOT - 1)));
    clear_watch();
    onset = k;
    ref_healthy = clocks.ppm[SRC_REF];
    clocks.set_ppm(SRC_REF, fault_ppm);
    while (first_reference < 0 && k < onset + bound + 4 * SLOT) wait_until_tick(k + SNAP_TICKS);
    check_that(first_reference >= 0 && first_primary < 0 && first_network < 0, $sformatf(
               "clk_ref step of %0.0f ppm: reference %0d, primary %0d, network %0d", fault_ppm,
               since(first_reference, onset), since(first_primary, onset),
               since(first_network, onset)));
    wait_until_tick(k + longint'(rng.range(0, 2 * SLOT)));
    clocks.set_ppm(SRC_REF, ref_healthy);
    wait_until_tick(k + longint'(rng.range(0, SLOT - 1)));
    if (!ref_outlier) return;

    clear_watch();
    onset = k;
    if (with_sys) begin
      clocks.set_ppm(SRC_SYS, -fault_ppm);
      wait_until_tick(onset + bound + 4 * SLOT);
      if (first_primary >= 0) latency = first_primary - onset;
      outcome = int'(latency >= 0 && latency <= bound && first_network < 0 && !ref_outlier &&
                     !sec_distrusted);
    end else begin
      limit = onset + 200 * SLOT;
      while ((ref_outlier || det_fast || det_slow || det_phase) && k < limit) begin
        wait_until_tick(k + SLOT);
      end
      outcome = int'(first_primary < 0 && first_network < 0 && !ref_outlier && !det_fast &&
                     !det_slow && !det_phase);
    end
    if (outcome != 1) begin
      $display(
          "INFO move %s from %0.0f ppm (sys %0.1f, ref %0.1f, net %0.1f ppm): primary %0d, reference %0d, network %0d ticks after the clk_ref return, fault 26 %0d, levels %0d%0d%0d",
          with_sys ? "run" : "tail", fault_ppm, clocks.ppm[SRC_SYS], clocks.ppm[SRC_REF],
          clocks.ppm[SRC_NET], since(first_primary, onset), since(first_reference, onset),
          since(first_network, onset), ref_outlier, det_fast, det_slow, det_phase);
    end
  endtask

  task automatic move_runs(int runs_per_case);
    int outcome;
    longint latency;
    int tried;
    int right;
    int skipped;
    longint worst_latency;
    real fault_ppm;
    bit met;
    $display(
        "RESULT move: healthy sources within +-%0.0f ppm of nominal; clk_ref steps to +-0.5%% or +-300 ppm until fault 26, runs on for up to 2 slots and returns, and clk_sys steps the other way within a slot",
        HEALTHY_HALF_SPAN_PPM);
    for (int kind = 0; kind < FAULT_KINDS; kind++) begin
      for (int with_sys = 1; with_sys >= 0; with_sys--) begin
        tried = 0;
        right = 0;
        skipped = 0;
        worst_latency = 0;
        for (int i = 0; i < runs_per_case; i++) begin
          fault_ppm = fault_ppm_of(kind);
          if (i % 2 != 0) fault_ppm = -fault_ppm;
          move_run(fault_ppm, bound_ticks_of(kind), bit'(with_sys), outcome, latency);
          if (outcome < 0) begin
            skipped++;
          end else begin
            tried++;
            right += outcome;
            if (outcome == 1 && latency > worst_latency) worst_latency = latency;
          end
        end
        met = tried > 0 && real'(right) >= BLAMED_RATIO_MIN * real'(tried);
        check_that(met, $sformatf("move %s %s target", fault_name_of(kind),
                                  with_sys ? "run" : "tail"));
        check_that(skipped * 2 <= runs_per_case, $sformatf(
                   "move %s: %0d of %0d runs without a reference blame at the clk_sys onset",
                   fault_name_of(kind), skipped, runs_per_case));
        if (with_sys != 0) begin
          $display(
              "TARGET move clk_sys %s inside a reference episode: %0d of %0d blamed on the primary within %0d ticks with the secondary trusted (%.2f%%, requirement >= 99%%), worst %0d ticks (%.2f us), %0d runs without a reference blame at the onset %s",
              fault_name_of(kind), right, tried, bound_ticks_of(kind),
              (tried > 0) ? 100.0 * real'(right) / real'(tried) : 0.0, worst_latency,
              real'(worst_latency) * TICK_NS / 1000.0, skipped, met ? "MET" : "MISSED");
        end else begin
          $display(
              "TARGET move tail of clk_ref %s: %0d of %0d episodes ended on the reference with no primary blame (%.2f%%, requirement >= 99%%), %0d runs without a reference blame at the return %s",
              fault_name_of(kind), right, tried,
              (tried > 0) ? 100.0 * real'(right) / real'(tried) : 0.0, skipped,
              met ? "MET" : "MISSED");
        end
      end
    end
  endtask

  // False blame: all three sources healthy, each wandering within +-50 ppm of nominal. Every run
  // starts from a reset, a run that loses the admission starts again, and only windows while
  // admitted count.
  task automatic false_blame_run(longint windows);
    bit admitted;
    longint windows_start;
    longint primary_start;
    longint reference_start;
    longint network_start;
    longint lost_start;
    longint exits_start;
    longint counted;
    longint false_blames;
    longint restarts;
    bit met;
    windows_start = admitted_evaluations;
    primary_start = primary_rises;
    reference_start = reference_rises;
    network_start = network_rises;
    lost_start = lost_rises;
    exits_start = admission_exits;
    restarts = 0;
    admitted = 0;
    while (admitted_evaluations - windows_start < windows && restarts < 10) begin
      if (restarts == 0 || net_state != NET_ADMITTED) begin
        healthy_start(admitted);
        restarts++;
      end else begin
        for (int i = 0; i < SOURCES; i++) begin
          clocks.ramp_to(source_e'(i), draw_healthy_ppm(rng, HEALTHY_HALF_SPAN_PPM), 32 * SLOT);
        end
        wait_until_tick(k + 32 * SLOT + longint'(rng.range(20, 200)) * SLOT);
      end
    end
    counted = admitted_evaluations - windows_start;
    false_blames = (reference_rises - reference_start) + (network_rises - network_start);
    check_that(lost_rises == lost_start, "no network loss among healthy sources");
    met = counted >= windows && real'(false_blames) <= FALSE_BLAMES_PER_WINDOW * real'(counted);
    check_that(met, "false blame target");
    $display(
        "TARGET false_blame: %0d reference blames and %0d network blames in %0d windows, sources within +-50 ppm of nominal with jitter (requirement <= 1 per 10000) %s",
        reference_rises - reference_start, network_rises - network_start, counted,
        met ? "MET" : "MISSED");
    $display(
        "RESULT false_blame: %0d primary faults, %0d network losses, %0d exits from admitted, %0d runs",
        primary_rises - primary_start, lost_rises - lost_start, admission_exits - exits_start,
        restarts);
  endtask

  // Band-first runs: the band is narrow enough to fire before the detector. The first band
  // episode after the onset must blame the faulty source, within one slot and 16 cycles of its
  // rise. Returns the outcome: 1 right, 0 wrong, -1 no band episode before the detector.
  task automatic band_run(source_e source, real fault_ppm, bit servo, real band_ns,
                          output int outcome, output longint delay, output longint rise_after,
                          output bit at_fall);
    bit admitted;
    longint onset;
    longint limit;
    longint rise_at;
    longint det_at;
    longint decided_at;
    bit on_reference;
    bit band_prev;
    real before_ppm;
    at_fall = 0;
    for (int i = 0; i < SOURCES; i++) begin
      clocks.set_ppm(source_e'(i), draw_healthy_ppm(rng, HEALTHY_HALF_SPAN_PPM));
    end
    band_enabled = 0;
    start_run(admitted);
    outcome = -1;
    delay = -1;
    rise_after = -1;
    if (!admitted) return;
    band.servo   = servo;
    band.band_ns = band_ns;
    band.start(TICK_NS * (clocks.rate(SRC_SYS) / clocks.rate(SRC_REF) - 1.0));
    band_enabled = 1;
    onset = (k / SLOT + 2) * SLOT + longint'(rng.range(0, SLOT - 1));
    wait_until_tick(onset);
    check_that(!xc_band && !det_fast && !det_slow && !det_phase,
               "no band or detector level before the onset");
    before_ppm = clocks.ppm[source];
    clocks.set_ppm(source, fault_ppm);

    rise_at = -1;
    det_at = -1;
    decided_at = -1;
    on_reference = 0;
    band_prev = 0;
    limit = onset + bound_ticks_of(fault_ppm > 1000.0 || fault_ppm < -1000.0 ? 0 : 1);
    while (k < limit && decided_at < 0) begin
      @(negedge clk);
      if (det_at < 0 && (det_fast || det_slow || det_phase)) det_at = k;
      if (rise_at < 0 && xc_band && !band_prev) rise_at = k;
      if (rise_at >= 0 && (fault_band || stat.net_status[12+KIND_BAND])) begin
        decided_at = k;
        on_reference = stat.net_status[12+KIND_BAND];
        at_fall = !xc_band;
      end
      band_prev = xc_band;
    end
    band_enabled = 0;
    if (rise_at < 0 || (det_at >= 0 && det_at <= rise_at)) return;
    rise_after = rise_at - onset;
    check_that(decided_at >= 0, "band episode undecided");
    if (decided_at < 0) return;
    delay = decided_at - rise_at;
    check_that(delay <= SLOT + 16, $sformatf("band decided %0d cycles after its rise", delay));
    outcome = (on_reference == (source == SRC_REF)) ? 1 : 0;
    if (outcome == 0) begin
      $display(
          "INFO band %s from %0.1f to %0.0f ppm servo %0d band %0.0f ns (sys %0.1f, ref %0.1f, net %0.1f ppm): rise %0d ticks after the onset at slot position %0d, blamed the %s %0d cycles after the rise%s in state %s; NR fast %0d slow %0d phase %0d, PN fast %0d slow %0d phase %0d",
          source_name(source), before_ppm, fault_ppm, servo, band_ns, clocks.ppm[SRC_SYS],
          clocks.ppm[SRC_REF], clocks.ppm[SRC_NET], rise_after, onset % SLOT, on_reference ? "reference" : "primary",
          delay, at_fall ? " at its fall" : "", net_state.name(), $signed(check.nr_val[KIND_FAST]),
          $signed(check.nr_val[KIND_SLOW]), $signed(check.nr_val[KIND_PHASE]),
          $signed(check.pn_val[KIND_FAST]), $signed(check.pn_val[KIND_SLOW]),
          $signed(check.pn_val[KIND_PHASE]));
    end
  endtask

  // Every source, size, sign and servo mode with the given number of runs each
  task automatic band_runs(int runs_per_case, real band_fast_ns, real band_slow_ns);
    source_e sources[2] = '{SRC_SYS, SRC_REF};
    int total_right;
    int total_first;
    $display(
        "RESULT band: healthy sources within +-%0.0f ppm of nominal, half of them at a corner; the faulty one steps to +-0.5%% (band %0.0f ns) or +-300 ppm (band %0.0f ns) from nominal at a random slot position; clk_net %0.0f MHz",
        HEALTHY_HALF_SPAN_PPM, band_fast_ns, band_slow_ns, 1000.0 / clocks.net_period_ns);
    total_right = 0;
    total_first = 0;
    foreach (sources[s]) begin
      for (int kind = 0; kind < FAULT_KINDS; kind++) begin
        for (int sign = 0; sign < 2; sign++) begin
          for (int servo = 0; servo < 2; servo++) begin
            int right;
            int first;
            int outcome;
            int wrong_at_fall;
            bit at_fall;
            longint delay;
            longint rise_after;
            longint worst_delay;
            longint rise_min;
            longint rise_max;
            real fault_ppm;
            real ratio;
            bit met;
            fault_ppm = (sign == 0) ? fault_ppm_of(kind) : -fault_ppm_of(kind);
            right = 0;
            first = 0;
            wrong_at_fall = 0;
            worst_delay = 0;
            rise_min = -1;
            rise_max = -1;
            for (int run = 0; run < runs_per_case; run++) begin
              band_run(sources[s], fault_ppm, 1'(servo), (kind == 0) ? band_fast_ns : band_slow_ns,
                       outcome, delay, rise_after, at_fall);
              if (outcome < 0) continue;
              wrong_at_fall += (outcome == 0) && at_fall;
              first++;
              right += outcome;
              if (delay > worst_delay) worst_delay = delay;
              if (rise_min < 0 || rise_after < rise_min) rise_min = rise_after;
              if (rise_after > rise_max) rise_max = rise_after;
            end
            ratio = (first > 0) ? real'(right) / real'(first) : 0.0;
            met   = first > 0 && ratio >= BLAMED_RATIO_MIN;
            check_that(met, $sformatf(
                       "band %s %0.0f ppm servo %0d blame target",
                       source_name(
                           sources[s]
                       ),
                       fault_ppm,
                       servo
                       ));
            total_right += right;
            total_first += first;
            $display(
                "TARGET band %s %s%s servo %s: %0d of %0d band-first episodes blamed on the %s (%.2f%%, requirement >= 99%%), %0d of %0d runs band-first, rise %0d to %0d ticks after the onset, decided at most %0d cycles after the rise, %0d wrong at a fall before the first evaluation %s",
                source_name(sources[s]), (sign == 0) ? "+" : "-", fault_name_of(kind),
                (servo != 0) ? "on" : "off", right, first,
                (sources[s] == SRC_REF) ? "reference" : "primary", ratio * 100.0, first,
                runs_per_case, rise_min, rise_max, worst_delay, wrong_at_fall,
                met ? "MET" : "MISSED");
          end
        end
      end
    end
    $display("RESULT band: %0d of %0d band-first episodes blamed right", total_right, total_first);
  endtask

  initial begin
    longint seed;
    int injections;
    longint windows;
    string test_name;
    int band_runs_per_case;
    int move_runs_per_case;
    real band_fast_ns;
    real band_slow_ns;
    real net_mhz;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "targets";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200_000_000;
    if (!$value$plusargs("injections=%d", injections)) injections = 24;
    if (!$value$plusargs("windows=%d", windows)) windows = 10000;
    if (!$value$plusargs("move_runs=%d", move_runs_per_case)) move_runs_per_case = 2;
    if (!$value$plusargs("band_runs=%d", band_runs_per_case)) band_runs_per_case = 20;
    if (!$value$plusargs("band_fast_ns=%f", band_fast_ns)) band_fast_ns = 50.0;
    if (!$value$plusargs("band_slow_ns=%f", band_slow_ns)) band_slow_ns = 20.0;
    if (!$value$plusargs("net_mhz=%f", net_mhz)) net_mhz = 125.0;

    rng = new(seed);
    clocks = new();
    clocks.net_period_ns = 1000.0 / net_mhz;
    band = new();
    band_enabled = 0;
    k = 0;
    cycles = 0;
    errors = 0;
    checks = 0;
    evaluations = 0;
    admitted_evaluations = 0;
    primary_rises = 0;
    reference_rises = 0;
    network_rises = 0;
    lost_rises = 0;
    admission_exits = 0;
    load_pending = 0;
    reload_pending = 0;
    cfg_run = cfg_reset();
    cfg.active = cfg_run;
    cfg.load = 1'b0;
    set_reload = 1'b0;
    snap.snap_valid = 1'b0;
    snap.snap = '0;
    snap.act_code = '0;
    snap.ref_gap = 1'b0;
    snap.sys_in_reset = 1'b0;
    snap.sys_faults = '0;
    net.sample_valid = 1'b0;
    net.sample_tick = '0;
    net.sample_time = '0;
    net.sample_net_valid = 1'b0;
    net.net_valid = 1'b1;
    net.lost = 1'b0;
    net.in_reset = 1'b0;
    rst_n = 1'b0;
    clear_watch();
    $display("vote statistics %s seed %0d, clk_net %0.0f MHz", test_name, seed, net_mhz);

    case (test_name)
      "targets": begin
        blame_runs(injections);
        move_runs(move_runs_per_case);
        false_blame_run(windows);
      end
      "blame": blame_runs(injections);
      "move": move_runs(move_runs_per_case);
      "false_blame": false_blame_run(windows);
      "band": band_runs(band_runs_per_case, band_fast_ns, band_slow_ns);
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("checks %0d, errors %0d, evaluations %0d, cycles %0d", checks, errors, evaluations,
             cycles);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule

// Tick and snapshot bridges under clock offsets, jitter, stalls and resets
module tb_bridges;
  timeunit 1ns; timeprecision 1ps;

  import wtb_pkg::*;

  localparam real REF_PERIOD_NS = 20.0;
  localparam real SYS_PERIOD_NS = 1000.0 / 360.0;
  localparam real REF_PERIOD_MAX_NS = REF_PERIOD_NS * 1.04;
  localparam real SYS_PERIOD_MAX_NS = SYS_PERIOD_NS * 1.04;
  localparam longint unsigned WATCHDOG_SYS_CYCLES = 3_000_000;
  localparam int unsigned GUARD_TICKS = 5;
  localparam int unsigned HIST_BINS = 10;

  // Clocks and resets
  logic clk_ref;
  logic clk_sys;
  logic rst_ref_pin_n;
  logic rst_sys_pin_n;
  logic rst_ref_n;
  logic rst_sys_n;

  wtb_osc #(
      .PERIOD_NS(REF_PERIOD_NS),
      .SALT     (1)
  ) u_osc_ref (
      .clk(clk_ref)
  );

  wtb_osc #(
      .PERIOD_NS(SYS_PERIOD_NS),
      .SALT     (2)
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

  // Bridges, connected as in the top
  tick_bundle_t bundle_next;
  tick_num_t    tick_num_next;
  tick_num_t    tick_gray;
  time_t        pri_time;
  time_t        src_time;
  logic         on_secondary;
  logic         span;
  logic         ref_lost;
  logic         ref_lost_model;
  logic         model_load_now;
  logic         span_model;
  logic         src_valid;
  logic         src_stale;
  tick_num_t    last_tick_num;
  logic         last_tick_known;
  fault_vec_t   sys_faults;
  logic         sys_lost;

  wtb_tick_if tick_if ();
  wtb_snap_if snap_if ();

  wtb_tick_bridge u_tick_bridge (
      .clk_ref      (clk_ref),
      .rst_ref_n    (rst_ref_n),
      .clk_sys      (clk_sys),
      .rst_sys_n    (rst_sys_n),
      .rst_sys_pin_n(rst_sys_pin_n),
      .rst_ref_pin_n(rst_ref_pin_n),
      .bundle_next  (bundle_next),
      .tick_num_next(tick_num_next),
      .sys_lost     (sys_lost),
      .tick_gray    (tick_gray),
      .tick_out     (tick_if)
  );

  wtb_snap_bridge u_snap_bridge (
      .clk_sys      (clk_sys),
      .rst_sys_n    (rst_sys_n),
      .clk_ref      (clk_ref),
      .rst_ref_n    (rst_ref_n),
      .rst_sys_pin_n(rst_sys_pin_n),
      .tick_in      (tick_if),
      .pri_time     (pri_time),
      .src_time     (src_time),
      .on_secondary (on_secondary),
      .span         (span),
      .ref_lost     (ref_lost),
      .src_valid    (src_valid),
      .src_stale    (src_stale),
      .sys_faults   (sys_faults),
      .snap_out     (snap_if)
  );

  // Bookkeeping
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned ticks_checked = 0;
  int unsigned latency_checked = 0;
  int unsigned snaps_checked = 0;
  int unsigned levels_checked = 0;
  int unsigned act_checked = 0;
  int unsigned gaps_seen = 0;
  int unsigned hist[HIST_BINS];
  real latency_min = 99.0;
  real latency_max = 0.0;
  real latency_sum = 0.0;
  real jitter_tolerance = 0.0;
  bit check_latency_mean = 1'b1;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("%0t ERROR: %s", $realtime, message);
  endtask

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) fail(message);
  endtask

  // Own random streams, one for each clock's process and one for the scenario. A clk_ref and a
  // clk_sys edge can fall in the same time step, and a shared stream would then hand out its
  // values in the order the simulator runs the two processes.
  longint unsigned ref_rng;
  longint unsigned sys_rng;
  longint unsigned scenario_rng;

  function automatic longint unsigned rand64(ref longint unsigned state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  // Vote levels of the bundles: random, all valid with the levels below, or none valid
  typedef enum {
    VOTE_RANDOM,
    VOTE_FIXED,
    VOTE_NONE
  } vote_mode_e;

  vote_mode_e vote_mode = VOTE_RANDOM;
  net_state_e vote_state = NET_OFF;
  logic       vote_distrusted = 1'b0;
  logic       vote_blamed = 1'b0;

  // With corr_fixed the bundles carry the valid flag and correction parity below
  bit         corr_fixed = 1'b0;
  logic       corr_valid = 1'b1;
  logic       corr_gen = 1'b0;

  // Slot ticks are multiples of 1024 in the design, so an odd tick never carries the slot flag
  function automatic tick_bundle_t random_bundle(tick_num_t k);
    logic [255:0] bits;
    tick_bundle_t bundle;
    bits = {rand64(ref_rng), rand64(ref_rng), rand64(ref_rng), rand64(ref_rng)};
    bundle = tick_bundle_t'(bits[BUNDLE_W-1:0]);
    if (k[0]) bundle.slot = 1'b0;
    if (vote_mode == VOTE_FIXED) begin
      bundle.vote_valid     = 1'b1;
      bundle.net_state      = vote_state;
      bundle.sec_distrusted = vote_distrusted;
      bundle.pri_blamed     = vote_blamed;
    end else if (vote_mode == VOTE_NONE) begin
      bundle.vote_valid = 1'b0;
    end
    if (corr_fixed) begin
      bundle.valid    = corr_valid;
      bundle.hold_gen = corr_gen;
    end
    return bundle;
  endfunction

  // Disturbances: gaps are allowed and latency is not measured inside these windows
  realtime sys_disturb_until = 0.0;
  realtime ref_disturb_until = 0.0;
  bit      sys_stopped = 1'b0;
  realtime sys_stop_time = 0.0;
  int      ref_quiet = 0;
  int      ref_run_edges = 0;
  int      sys_quiet = 0;

  function automatic bit sys_disturbed();
    return sys_stopped || ($realtime < sys_disturb_until) || !rst_sys_pin_n;
  endfunction

  // Ref side record of every tick sent
  typedef struct {
    longint unsigned k;
    tick_bundle_t    bundle;
    realtime         t;
    bit              in_reset;
  } sent_t;

  sent_t           sent  [$];
  longint unsigned ref_k;

  always @(posedge clk_ref) begin
    sent_t entry;
    if (ref_k > 0) begin
      check(tick_gray == (tick_num_t'(ref_k) ^ (tick_num_t'(ref_k) >> 1)),
            "Gray tick count out of step");
    end
    if (rst_ref_n) begin
      entry.k        = ref_k + 1;
      entry.bundle   = bundle_next;
      entry.t        = $realtime;
      entry.in_reset = 1'b0;
      if (tick_num_t'(entry.k) != tick_num_next) fail("testbench tick number out of step");
      sent.push_back(entry);
      ref_k = ref_k + 1;
    end else begin
      if (sent.size() == 0 || !sent[$].in_reset) begin
        entry.k        = 0;
        entry.bundle   = '0;
        entry.t        = $realtime;
        entry.in_reset = 1'b1;
        sent.push_back(entry);
      end
      ref_k = 0;
    end
    tick_num_next <= tick_num_t'(ref_k + 1);
    bundle_next   <= random_bundle(tick_num_t'(ref_k + 1));
    if (rand64(ref_rng) % 16 == 0) begin
      sys_lost        <= !sys_lost;
      sys_lost_change <= $realtime;
    end
  end

  // Snapshot model
  typedef struct {
    snap_t   value;
    realtime t;
    bit      droppable;
    bit      stale;
  } expect_snap_t;

  expect_snap_t    expect_snaps             [      $];
  realtime         stale_until = -1.0;
  realtime         droppable_until = -1.0;
  snap_t           last_loaded;
  realtime         last_load_time = -1000.0;
  bit              flag_model = 1'b0;
  int unsigned     ticks_since = 0;
  longint unsigned count_model = 0;

  // Sys side observation
  typedef struct {
    net_state_e state;
    logic       distrusted;
    logic       blamed;
  } kept_t;

  kept_t       kept_model = '{NET_OFF, 1'b0, 1'b0};
  logic        sys_reset_seen_n = 1'b0;
  int unsigned kept_checks = 0;

  // Correction flag: set with an observed tick whose bundle is valid and whose parity differs
  // from that of the last observed bundle, never with the first tick after the clk_sys reset
  logic        corr_gen_model = 1'b0;
  bit          corr_gen_known = 1'b0;
  int unsigned corr_flags = 0;
  int unsigned corr_flag_checks = 0;
  realtime         edge_time                [      5];
  longint          last_g = -1;
  longint unsigned sys_cycles = 0;
  fault_vec_t      fault_model = '0;
  int unsigned     events_sent              [FAULT_N];
  int unsigned     pulses_seen              [FAULT_N];
  realtime         last_pulse_time          [FAULT_N];
  bit              random_faults = 1'b1;
  int unsigned     ref_resets = 0;
  realtime         sys_lost_change = 0.0;
  realtime         ref_pin_change = 0.0;
  realtime         sys_pin_change = 0.0;

  function automatic expect_snap_t marked(expect_snap_t entry);
    if (entry.t <= stale_until) entry.stale = 1'b1;
    if (entry.t <= droppable_until) entry.droppable = 1'b1;
    return entry;
  endfunction

  // Newest tick of that number among the 300 sent before limit_time. After a long clk_sys stall
  // many more ticks follow limit_time, so those are passed over without counting.
  function automatic longint find_sent(tick_num_t number, realtime limit_time);
    int unsigned older = 0;
    for (int i = sent.size() - 1; i >= 0 && older < 300; i--) begin
      if (sent[i].t < limit_time) begin
        older++;
        if (tick_num_t'(sent[i].k) == number) return longint'(i);
      end
    end
    return -1;
  endfunction

  always @(posedge clk_sys) begin
    realtime      capture_time;
    realtime      average;
    real          latency;
    longint       g;
    expect_snap_t entry;
    int           newest;
    longint       kept_g;

    sys_cycles++;
    if (sys_cycles > WATCHDOG_SYS_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog after %0d sys cycles", sys_cycles);
    end
    for (int i = 4; i > 0; i--) edge_time[i] = edge_time[i-1];
    edge_time[0] = $realtime;
    capture_time = edge_time[1];
    sys_quiet = sys_disturbed() ? 0 : sys_quiet + 1;

    // Kept vote levels: reset with clk_sys, taken from observed bundles with vote_valid
    if (!sys_reset_seen_n) begin
      kept_model = '{NET_OFF, 1'b0, 1'b0};
    end else if (tick_if.tick) begin
      kept_g = find_sent(tick_if.tick_num, capture_time);
      if (kept_g >= 0 && sent[kept_g].bundle.vote_valid) begin
        kept_model = '{sent[kept_g].bundle.net_state, sent[kept_g].bundle.sec_distrusted,
                       sent[kept_g].bundle.pri_blamed};
      end
    end
    sys_reset_seen_n = rst_sys_n;
    if (sys_cycles > 1) begin
      kept_checks++;
      check(tick_if.net_state_kept == kept_model.state &&
          tick_if.sec_distrusted_kept == kept_model.distrusted &&
          tick_if.pri_blamed_kept == kept_model.blamed, $sformatf(
          "kept vote levels %0d %0b %0b, expected %0d %0b %0b", tick_if.net_state_kept,
          tick_if.sec_distrusted_kept, tick_if.pri_blamed_kept, kept_model.state,
          kept_model.distrusted, kept_model.blamed));
    end

    // Correction flag against the model
    if (!rst_sys_n) begin
      corr_gen_known = 1'b0;
    end else if (tick_if.tick) begin
      corr_flag_checks++;
      check(tick_if.hold_corr_new == (corr_gen_known && tick_if.bundle.valid &&
                                       tick_if.bundle.hold_gen != corr_gen_model), $sformatf(
            "correction flag %0b at tick %0d (valid %0b, parity %0b after %0b, %0s)",
            tick_if.hold_corr_new, tick_if.tick_num, tick_if.bundle.valid,
            tick_if.bundle.hold_gen, corr_gen_model,
            corr_gen_known ? "parity known" : "first tick after the reset"));
      corr_gen_model = tick_if.bundle.hold_gen;
      corr_gen_known = 1'b1;
    end else begin
      check(!tick_if.hold_corr_new, "correction flag without a tick");
    end
    if (rst_sys_n && tick_if.hold_corr_new) corr_flags++;

    // Observed tick against the record
    if (!rst_sys_n || !rst_ref_pin_n) last_tick_known = 1'b0;
    if (rst_sys_n && tick_if.tick) begin
      g = find_sent(tick_if.tick_num, capture_time);
      ticks_checked++;
      if (last_tick_known) begin
        check(tick_if.skipped == (tick_if.tick_num != tick_num_t'(last_tick_num + 1'b1)),
              $sformatf("skipped flag %0b wrong at tick %0d after %0d", tick_if.skipped,
                        tick_if.tick_num, last_tick_num));
      end
      last_tick_num   = tick_if.tick_num;
      last_tick_known = 1'b1;
      check(g >= 0, $sformatf("tick %0d was never sent", tick_if.tick_num));
      if (g >= 0) begin
        check(tick_if.bundle == sent[g].bundle, $sformatf(
              "bundle of tick %0d differs from the one sent", tick_if.tick_num));
        check(g > last_g, $sformatf("tick %0d observed again or out of order", tick_if.tick_num));
        if (g != last_g + 1) begin
          gaps_seen++;
          check(sys_disturbed() || last_g < 0, $sformatf(
                "ticks %0d to %0d missed", last_g + 1, g - 1));
        end else if (!sys_disturbed() && sys_quiet > 8) begin
          average = (capture_time - edge_time[4]) / 3.0;
          latency = (capture_time - sent[g].t) / average;
          latency_checked++;
          check(latency >= 2.0 - jitter_tolerance && latency <= 3.0 + jitter_tolerance, $sformatf(
                "tick %0d seen %0.3f sys cycles after its edge", tick_if.tick_num, latency));
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          latency_sum += latency;
          if (latency >= 2.0 && latency < 3.0) hist[int'($floor((latency-2.0)*HIST_BINS))]++;
          else if (latency >= 3.0) hist[HIST_BINS-1]++;
          else hist[0]++;
        end
        last_g = g;
      end
    end

    // Every tick older than three sys cycles has been observed. A tick sent in this time step
    // is left out, because it is queued only if the clk_ref process ran first.
    newest = sent.size() - 1;
    if (newest >= 0 && sent[newest].t == $realtime) newest--;
    if (rst_sys_n && !sys_disturbed() && sys_quiet > 8 && newest > 0) begin
      for (int i = newest; i >= newest - 1; i--) begin
        if (sent[i].t < capture_time - 3.0 * (capture_time - edge_time[4]) / 3.0 - jitter_tolerance
            * SYS_PERIOD_NS) begin
          check(last_g >= longint'(i), $sformatf(
                "tick %0d not observed within 3 sys cycles", sent[i].k));
          break;
        end
      end
    end

    // Snapshot loads
    model_load_now = 1'b0;
    if (!rst_sys_n) begin
      if (flag_model) begin
        entry.value     = last_loaded;
        entry.t         = $realtime;
        entry.droppable = ($realtime - last_load_time) < 4.0 * REF_PERIOD_MAX_NS;
        entry.stale     = 1'b0;
        expect_snaps.push_back(entry);
        flag_model = 1'b0;
      end
      foreach (expect_snaps[i]) begin
        if ($realtime - expect_snaps[i].t < 4.0 * REF_PERIOD_MAX_NS) expect_snaps[i].droppable = 1;
      end
      ticks_since = 0;
    end else if (tick_if.tick) begin
      if (tick_if.tick_num[SNAP_TICKS_LOG2-1:0] == '0 && ticks_since >= GUARD_TICKS) begin
        entry.value.tick         = tick_if.tick_num;
        entry.value.span         = span || span_model;
        entry.value.ref_lost     = ref_lost || ref_lost_model;
        model_load_now           = 1'b1;
        entry.value.src_valid    = src_valid;
        entry.value.src_stale    = src_stale;
        entry.value.on_secondary = on_secondary;
        entry.value.sys_count    = count_model[SYS_CNT_W-1:0];
        entry.value.pri_time     = pri_time;
        entry.value.src_time     = src_time;
        entry.t                  = $realtime;
        entry.droppable          = 1'b0;
        entry.stale              = 1'b0;
        expect_snaps.push_back(entry);
        if ($test$plusargs("debug")) $display("%0t load tick %0d", $realtime, entry.value.tick);
        last_loaded    = entry.value;
        last_load_time = $realtime;
        flag_model     = !flag_model;
        ticks_since    = 0;
      end else begin
        ticks_since++;
      end
    end
    if (!rst_sys_n) ref_lost_model = 1'b0;
    else if (model_load_now) ref_lost_model = ref_lost;
    if (!rst_sys_n) span_model = 1'b1;
    else if (model_load_now) span_model = span;
    else if (span) span_model = 1'b1;
    else if (ref_lost) ref_lost_model = 1'b1;
    count_model = rst_sys_n ? count_model + 1 : 0;

    // Ref reset pin level
    if (sys_quiet > 3 && $realtime - ref_pin_change > 3.0 * SYS_PERIOD_MAX_NS) begin
      levels_checked++;
      check(tick_if.ref_in_reset == !rst_ref_pin_n,
            "ref_in_reset does not follow the ref reset pin");
    end

    // Fault events, each rising edge of a sys fault level seen out of reset
    for (int b = 0; b < FAULT_N; b++) begin
      if (rst_sys_n && SYS_FAULT_MASK[b] && sys_faults[b] && !fault_model[b]) begin
        events_sent[b]++;
      end
      fault_model[b] = rst_sys_n && sys_faults[b];
    end

    // Lost clk_sys level
    if (sys_quiet > 3 && $realtime - sys_lost_change > 3.0 * SYS_PERIOD_MAX_NS) begin
      levels_checked++;
      check(tick_if.sys_lost == sys_lost, "sys_lost does not follow the clk_ref level");
    end

    // New inputs for the next cycle
    pri_time     <= time_t'({rand64(sys_rng), rand64(sys_rng)});
    src_time     <= time_t'({rand64(sys_rng), rand64(sys_rng)});
    on_secondary <= rand64(sys_rng) % 2 == 0;
    span         <= rand64(sys_rng) % 2 == 0;
    ref_lost     <= rand64(sys_rng) % 2 == 0;
    src_valid    <= rand64(sys_rng) % 2 == 0;
    src_stale    <= rand64(sys_rng) % 2 == 0;
    if (random_faults && rand64(sys_rng) % 64 == 0) begin
      sys_faults <= sys_faults ^ (64'd1 << (rand64(sys_rng) % 64));
    end
  end

  // Ref side observation
  logic    [ACT_CODE_W-1:0] act_prev;
  realtime                  ref_edge_prev = 0.0;
  realtime                  sys_quiet_since = 0.0;

  function automatic logic [ACT_CODE_W-1:0] from_gray(logic [ACT_CODE_W-1:0] code);
    logic [ACT_CODE_W-1:0] value;
    value[ACT_CODE_W-1] = code[ACT_CODE_W-1];
    for (int i = ACT_CODE_W - 2; i >= 0; i--) value[i] = value[i+1] ^ code[i];
    return value;
  endfunction

  always @(posedge clk_ref) begin
    expect_snap_t entry;
    bit matched;
    logic [ACT_CODE_W-1:0] act_value;
    logic [ACT_CODE_W-1:0] act_step;
    realtime read_time;

    read_time = ref_edge_prev;
    ref_edge_prev = $realtime;
    ref_quiet = (!rst_ref_n || $realtime < ref_disturb_until) ? 0 : ref_quiet + 1;
    if (sys_disturbed()) sys_quiet_since = $realtime;

    // Pairs captured before a ref reset ended belong to the old tick count and must not
    // be delivered. Those captured while the flag synchronizer refills may be. Pairs are
    // marked by their capture time when they are taken from the queue, because one captured
    // in the time step of this edge may not be queued yet.
    ref_run_edges = rst_ref_n ? ref_run_edges + 1 : 0;
    if (!rst_ref_n) stale_until = $realtime;
    else if (ref_run_edges < 3) droppable_until = $realtime;

    if (rst_ref_n && snap_if.snap_valid) begin
      if ($test$plusargs("debug"))
        $display("%0t got tick %0d q %0d", $realtime, snap_if.snap.tick, expect_snaps.size());
      matched = 1'b0;
      snaps_checked++;
      while (expect_snaps.size() > 0) begin
        entry = marked(expect_snaps.pop_front());
        if (entry.value == snap_if.snap) begin
          matched = 1'b1;
          check(!entry.stale, $sformatf(
                "snapshot of tick %0d from before the ref reset delivered", entry.value.tick));
          if (ref_quiet > 4) begin
            check(read_time - entry.t <= 3.0 * REF_PERIOD_MAX_NS, $sformatf(
                  "snapshot of tick %0d took %0.1f ns", entry.value.tick, read_time - entry.t));
          end
          break;
        end else if (!entry.droppable && !entry.stale) begin
          fail($sformatf(
               "snapshot of tick %0d missing or torn, got tick %0d",
               entry.value.tick,
               snap_if.snap.tick
               ));
          break;
        end
      end
      check(matched || errors > 0, $sformatf("unexpected snapshot of tick %0d", snap_if.snap.tick));
    end

    // Activity code
    act_value = from_gray(snap_if.act_code);
    act_step  = act_value - act_prev;
    act_prev  = act_value;
    if (ref_quiet > 4 && $realtime - sys_quiet_since > 4.0 * REF_PERIOD_MAX_NS) begin
      act_checked++;
      check(act_step >= 5 && act_step <= 9, $sformatf(
            "activity code moved by %0d in one ref cycle", act_step));
    end else if (ref_quiet > 4 && sys_stopped && $realtime - sys_stop_time > 4.0 * REF_PERIOD_MAX_NS) begin
      act_checked++;
      check(act_step == 0, "activity code moves while clk_sys is stopped");
    end

    // Fault event pulses
    for (int b = 0; b < FAULT_N; b++) begin
      if (rst_ref_n && snap_if.sys_faults[b]) begin
        pulses_seen[b]++;
        last_pulse_time[b] = $realtime;
        check(SYS_FAULT_MASK[b], $sformatf("fault %0d is not a sys fault", b));
      end
    end

    // Reset level
    if (ref_quiet > 3) begin
      if ($realtime - sys_pin_change > 3.0 * REF_PERIOD_MAX_NS) begin
        levels_checked++;
        check(snap_if.sys_in_reset == !rst_sys_pin_n,
              "sys_in_reset does not follow the sys reset pin");
      end
    end
  end

  // Stall pulse. Every restart edge that follows more than one clk_ref edge since the edge
  // before it shows missed edges, however many, clk_ref resets included. The pulse is read at
  // the third edge after that one. A clk_sys reset restarts the count, so the check waits for
  // a single step after it. Gaps of a whole number of 1,024 edges, and one edge more or less,
  // are counted apart, because the clk_ref cycle count alone does not move across them.
  localparam int unsigned CYCLE_MOD = 1024;
  localparam int unsigned STALL_READ_EDGES = 3;

  // clk_ref edges as a running count, updated nonblocking, so that clk_sys reads the count from
  // before a clk_ref edge of its own time step, as the design's flops do
  int unsigned ref_edge_count = 0;
  int unsigned ref_edge_count_seen = 0;
  int unsigned edges_per_sys[STALL_READ_EDGES + 1];
  int unsigned sys_run_edges = 0;
  bit          single_step_seen = 1'b0;
  int unsigned stall_pulses = 0;
  int unsigned stalls_expected = 0;
  int unsigned stall_checks = 0;
  int unsigned wrap_gaps[3];

  always @(posedge clk_ref) ref_edge_count <= ref_edge_count + 1;

  always @(posedge clk_sys) begin
    bit expected;
    for (int i = STALL_READ_EDGES; i > 0; i--) edges_per_sys[i] = edges_per_sys[i-1];
    edges_per_sys[0] = ref_edge_count - ref_edge_count_seen;
    ref_edge_count_seen = ref_edge_count;
    if (!rst_sys_n) begin
      sys_run_edges    = 0;
      single_step_seen = 1'b0;
    end else begin
      sys_run_edges++;
      expected = single_step_seen && sys_run_edges > STALL_READ_EDGES + 2 &&
          edges_per_sys[STALL_READ_EDGES] > 1;
      if (expected && edges_per_sys[STALL_READ_EDGES] >= CYCLE_MOD - 1) begin
        case (edges_per_sys[STALL_READ_EDGES] % CYCLE_MOD)
          CYCLE_MOD - 1: wrap_gaps[0]++;
          0: wrap_gaps[1]++;
          1: wrap_gaps[2]++;
          default: ;
        endcase
      end
      if (sys_run_edges > STALL_READ_EDGES + 2) begin
        check(tick_if.stall == expected, $sformatf(
              "stall pulse %0b, %0d clk_ref edges before the restart edge", tick_if.stall,
              edges_per_sys[STALL_READ_EDGES]));
        stall_checks++;
      end
      if (tick_if.stall) stall_pulses++;
      if (expected) stalls_expected++;
      if (sys_run_edges > STALL_READ_EDGES + 2 && edges_per_sys[STALL_READ_EDGES] == 1) begin
        single_step_seen = 1'b1;
      end
    end
  end

  // Scenario steps
  task automatic run_ns(input real duration_ns);
    #(duration_ns);
  endtask

  task automatic sys_stall(input real duration_ns);
    @(negedge clk_sys);
    sys_stopped   = 1'b1;
    sys_stop_time = $realtime;
    u_osc_sys.stop();
    #(duration_ns);
    u_osc_sys.start();
    sys_stopped = 1'b0;
    sys_disturb_until = $realtime + 10.0 * SYS_PERIOD_MAX_NS;
  endtask

  task automatic ref_stall(input real duration_ns);
    @(negedge clk_ref);
    u_osc_ref.stop();
    ref_disturb_until = $realtime + duration_ns + 4.0 * REF_PERIOD_MAX_NS;
    #(duration_ns);
    u_osc_ref.start();
  endtask

  task automatic sys_reset_pulse(input real duration_ns);
    rst_sys_pin_n  = 1'b0;
    sys_pin_change = $realtime;
    if ($test$plusargs("debug")) $display("%0t sys reset %0.1f", $realtime, duration_ns);
    #(duration_ns);
    rst_sys_pin_n = 1'b1;
    sys_pin_change = $realtime;
    sys_disturb_until = $realtime + 10.0 * SYS_PERIOD_MAX_NS;
  endtask

  task automatic ref_reset_pulse(input real duration_ns);
    ref_resets++;
    rst_ref_pin_n  = 1'b0;
    ref_pin_change = $realtime;
    if ($test$plusargs("debug")) $display("%0t ref reset %0.1f", $realtime, duration_ns);
    sys_disturb_until = $realtime + duration_ns + 2.0 * REF_PERIOD_MAX_NS;
    #(duration_ns);
    rst_ref_pin_n     = 1'b1;
    ref_pin_change    = $realtime;
    ref_disturb_until = $realtime + 4.0 * REF_PERIOD_MAX_NS;
    sys_disturb_until = $realtime + 2.0 * REF_PERIOD_MAX_NS + 10.0 * SYS_PERIOD_MAX_NS;
  endtask

  // One-cycle level pulse on a sys fault, set and cleared on falling edges of clk_sys
  task automatic fault_event(input int b);
    @(negedge clk_sys);
    sys_faults[b] = 1'b1;
    @(negedge clk_sys);
    sys_faults[b] = 1'b0;
  endtask

  function automatic int unsigned sum_events();
    int unsigned total = 0;
    for (int b = 0; b < FAULT_N; b++) total += events_sent[b];
    return total;
  endfunction

  function automatic int unsigned all_pulses();
    int unsigned total = 0;
    for (int b = 0; b < FAULT_N; b++) total += pulses_seen[b];
    return total;
  endfunction

  // Directed events against the rate rule of the crossing
  task automatic event_checks();
    int          faults[$];
    int unsigned first_count;
    int unsigned total;
    realtime     sent_at;
    random_faults = 1'b0;
    sys_faults    = '0;
    run_ns(1_000.0);
    for (int b = 0; b < FAULT_N; b++) if (SYS_FAULT_MASK[b]) faults.push_back(b);

    // one event of every fault, with its pulse latency
    foreach (faults[i]) begin
      first_count = pulses_seen[faults[i]];
      fault_event(faults[i]);
      sent_at = $realtime - SYS_PERIOD_NS;
      run_ns(300.0);
      check(pulses_seen[faults[i]] - first_count == 1, $sformatf(
            "one-cycle event of fault %0d confirmed %0d times", faults[i],
            pulses_seen[faults[i]] - first_count));
      check(last_pulse_time[faults[i]] - sent_at <= 4.0 * REF_PERIOD_MAX_NS, $sformatf(
            "pulse of fault %0d came %0.1f ns after the event", faults[i],
            last_pulse_time[faults[i]] - sent_at));
    end

    // back to back, two clk_sys cycles apart
    foreach (faults[i]) begin
      first_count = pulses_seen[faults[i]];
      fault_event(faults[i]);
      fault_event(faults[i]);
      run_ns(400.0);
      check(pulses_seen[faults[i]] - first_count == 2, $sformatf(
            "two back-to-back events of fault %0d confirmed %0d times", faults[i],
            pulses_seen[faults[i]] - first_count));
    end

    // a burst merges into the one in flight and one waiting
    first_count = pulses_seen[F_ACCESS];
    repeat (5) fault_event(F_ACCESS);
    run_ns(400.0);
    check(pulses_seen[F_ACCESS] - first_count == 2, $sformatf(
          "burst of five events confirmed %0d times, expected 2", pulses_seen[F_ACCESS] - first_count));

    // An event in the very cycle in which the waiting event is sent, or one cycle later, waits
    // for the next acknowledge. The send cycle is found from the crossing's own request state.
    for (int unsigned later = 0; later < 2; later++) begin
      first_count = pulses_seen[F_ACCESS];
      fault_event(F_ACCESS);
      fault_event(F_ACCESS);
      @(negedge clk_sys);
      while (!(u_snap_bridge.g_fault[F_ACCESS].g_event.u_event.acknowledged &&
               u_snap_bridge.g_fault[F_ACCESS].g_event.u_event.waiting_q)) begin
        @(negedge clk_sys);
      end
      repeat (later) @(negedge clk_sys);
      sys_faults[F_ACCESS] = 1'b1;
      @(negedge clk_sys);
      sys_faults[F_ACCESS] = 1'b0;
      run_ns(400.0);
      check(pulses_seen[F_ACCESS] - first_count == 3, $sformatf(
            "event %0d cycles after the waiting one was sent confirmed %0d of 3 times", later,
            pulses_seen[F_ACCESS] - first_count));
    end

    // events further apart than the round trip
    first_count = pulses_seen[F_MONOTONIC];
    repeat (3) begin
      fault_event(F_MONOTONIC);
      run_ns(4.0 * REF_PERIOD_MAX_NS + 3.0 * SYS_PERIOD_MAX_NS);
    end
    run_ns(200.0);
    check(pulses_seen[F_MONOTONIC] - first_count == 3, $sformatf(
          "three spaced events confirmed %0d times", pulses_seen[F_MONOTONIC] - first_count));

    // a level held high is one event
    first_count = pulses_seen[F_BOTH_BAD];
    @(negedge clk_sys);
    sys_faults[F_BOTH_BAD] = 1'b1;
    run_ns(1_000.0);
    @(negedge clk_sys);
    sys_faults[F_BOTH_BAD] = 1'b0;
    run_ns(200.0);
    check(pulses_seen[F_BOTH_BAD] - first_count == 1, $sformatf(
          "a long level confirmed %0d times", pulses_seen[F_BOTH_BAD] - first_count));

    // events during a clk_ref reset merge into one after it
    first_count = pulses_seen[F_ACCESS];
    fork
      ref_reset_pulse(300.0);
      begin
        run_ns(60.0);
        repeat (3) begin
          fault_event(F_ACCESS);
          run_ns(40.0);
        end
      end
    join
    check(pulses_seen[F_ACCESS] == first_count, "event pulse while clk_ref was in reset");
    run_ns(400.0);
    check(pulses_seen[F_ACCESS] - first_count == 1, $sformatf(
          "events during a clk_ref reset confirmed %0d times, expected 1",
          pulses_seen[F_ACCESS] - first_count));

    // events during a clk_ref stall: the one in flight and one merged
    first_count = pulses_seen[F_REG_INTEGRITY];
    fork
      ref_stall(600.0);
      begin
        run_ns(60.0);
        repeat (4) begin
          fault_event(F_REG_INTEGRITY);
          run_ns(50.0);
        end
      end
    join
    run_ns(400.0);
    check(pulses_seen[F_REG_INTEGRITY] - first_count == 2, $sformatf(
          "events during a clk_ref stall confirmed %0d times, expected 2",
          pulses_seen[F_REG_INTEGRITY] - first_count));

    // a clk_sys reset is never taken for an event
    total = all_pulses();
    sys_reset_pulse(100.0);
    run_ns(600.0);
    check(all_pulses() == total, "pulse after a clk_sys reset without an event");

    // an event in flight when clk_ref resets: at most one pulse after the reset, at least one in all
    for (int offset = 0; offset < 12; offset++) begin
      int unsigned after_reset;
      first_count = pulses_seen[F_ACCESS];
      fault_event(F_ACCESS);
      if (offset > 0) run_ns(5.0 * offset);
      ref_reset_pulse(80.0);
      after_reset = pulses_seen[F_ACCESS];
      run_ns(400.0);
      check(pulses_seen[F_ACCESS] - after_reset <= 1, $sformatf(
            "event in flight at a clk_ref reset %0d ns later confirmed %0d times after it",
            5 * offset, pulses_seen[F_ACCESS] - after_reset));
      check(pulses_seen[F_ACCESS] - first_count >= 1, $sformatf(
            "event in flight at a clk_ref reset %0d ns later lost", 5 * offset));
    end

    // and nothing else moved
    foreach (faults[i]) begin
      check(pulses_seen[faults[i]] <= events_sent[faults[i]] + ref_resets, $sformatf(
            "fault %0d: %0d pulses for %0d events", faults[i], pulses_seen[faults[i]],
            events_sent[faults[i]]));
    end
  endtask

  function automatic real rand_range(input real low, input real high);
    return low + (high - low) * real'(rand64(scenario_rng) >> 11) / 9007199254740992.0;
  endfunction

  task automatic set_vote(input vote_mode_e mode, input net_state_e state, input logic distrusted,
                          input logic blamed);
    vote_mode       = mode;
    vote_state      = state;
    vote_distrusted = distrusted;
    vote_blamed     = blamed;
  endtask

  task automatic kept_expect(input net_state_e state, input logic distrusted, input logic blamed,
                             input string after);
    check(tick_if.net_state_kept == state && tick_if.sec_distrusted_kept == distrusted &&
          tick_if.pri_blamed_kept == blamed, $sformatf(
          "kept vote levels %0d %0b %0b after %s, expected %0d %0b %0b", tick_if.net_state_kept,
          tick_if.sec_distrusted_kept, tick_if.pri_blamed_kept, after, state, distrusted, blamed));
  endtask

  // Parity change in the bundles from the next clk_ref edge on
  task automatic corr_set(input logic valid, input logic gen);
    @(negedge clk_ref);
    corr_valid = valid;
    corr_gen   = gen;
  endtask

  // Bundles with the valid flag given and the parity changed or kept, for a while
  task automatic corr_phase(input logic valid, input bit change, input real duration_ns);
    corr_set(valid, change ? !corr_gen : corr_gen);
    run_ns(duration_ns);
  endtask

  task automatic corr_expect(input int unsigned flags_before, input int unsigned count,
                             input string after);
    check(corr_flags - flags_before == count, $sformatf("%0d correction flags after %s, expected %0d",
                                                  corr_flags - flags_before, after, count));
  endtask

  // Directed parity changes: plain, over a clk_sys stall, over a clk_sys reset and in bundles
  // without valid
  task automatic corr_checks();
    int unsigned flags_before;
    corr_fixed = 1'b1;
    corr_phase(1'b1, 1'b0, 2_000.0);

    flags_before = corr_flags;
    corr_phase(1'b1, 1'b1, 1_000.0);
    corr_expect(flags_before, 1, "one parity change");

    // The stall starts within 8 ns of a clk_ref edge and the change lands at the next edge, so
    // clk_sys skips the tick of the change. The tick of the edge before may still come out of
    // the synchronizer after the restart, and the first skipped tick must then bring the change.
    for (int i = 0; i < 8; i++) begin
      real stall_ns;
      int  wait_cycles;
      stall_ns = rand_range(45.0, 400.0);
      flags_before = corr_flags;
      @(posedge clk_ref);
      #2;
      fork
        sys_stall(stall_ns);
        corr_set(1'b1, !corr_gen);
      join
      wait_cycles = 0;
      do begin
        @(posedge clk_sys);
        wait_cycles++;
      end while (!(tick_if.tick && tick_if.skipped) && wait_cycles < 16);
      check(tick_if.tick && tick_if.skipped && tick_if.hold_corr_new, $sformatf(
            "first skipped tick after a %0.1f ns stall: tick %0b, correction flag %0b", stall_ns,
            tick_if.tick, tick_if.hold_corr_new));
      run_ns(1_000.0);
      corr_expect(flags_before, 1, "a parity change inside a clk_sys stall");
    end

    // A clk_sys reset with each parity before it and in it, changed or not. The bridge
    // starts from parity 0, and the first tick after the reset only takes the parity.
    for (int i = 0; i < 4; i++) begin
      logic reset_gen;
      reset_gen = i[1];
      corr_phase(1'b1, corr_gen != i[0], 1_000.0);
      flags_before = corr_flags;
      fork
        sys_reset_pulse(rand_range(100.0, 300.0));
        begin
          run_ns(20.0);
          corr_set(1'b1, reset_gen);
        end
      join
      run_ns(2_000.0);
      corr_expect(flags_before, 0, $sformatf("a clk_sys reset with parity %0b before and %0b in it",
                                             i[0], reset_gen));
      corr_phase(1'b1, 1'b1, 1_000.0);
      corr_expect(flags_before, 1, "the next parity change after a clk_sys reset");
    end

    // bundles without valid: the parity they carry is taken, and nothing is flagged
    flags_before = corr_flags;
    corr_phase(1'b0, 1'b1, 1_000.0);
    corr_phase(1'b1, 1'b0, 1_000.0);
    corr_expect(flags_before, 0, "a parity change in bundles without valid");
    corr_phase(1'b0, 1'b1, 500.0);
    corr_phase(1'b0, 1'b1, 500.0);
    corr_phase(1'b1, 1'b0, 1_000.0);
    corr_expect(flags_before, 0, "a parity change and back in bundles without valid");
    corr_phase(1'b1, 1'b1, 1_000.0);
    corr_expect(flags_before, 1, "a parity change with valid after bundles without valid");

    // bundles without valid, then a clk_sys stall over the return of valid
    flags_before = corr_flags;
    corr_phase(1'b0, 1'b1, 200.0);
    fork
      sys_stall(300.0);
      begin
        run_ns(100.0);
        corr_set(1'b1, corr_gen);
      end
    join
    run_ns(1_000.0);
    corr_expect(flags_before, 0, "a clk_sys stall over bundles without valid");
    corr_fixed = 1'b0;
  endtask

  task automatic set_ppm(input real sys_ppm, input real ref_ppm);
    u_osc_sys.set_ppm(sys_ppm);
    u_osc_ref.set_ppm(ref_ppm);
  endtask

  initial begin
    string scenario;
    int unsigned seed;
    real stall_lengths[5] = '{100.0, 300.0, 1_000.0, 3_000.0, 10_000.0};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "nominal";
    ref_rng      = 64'hD1B5_4A32_D192_ED03 ^ longint'(seed);
    sys_rng      = 64'h94D0_49BB_1331_11EB ^ longint'(seed);
    scenario_rng = 64'hBF58_476D_1CE4_E5B9 ^ longint'(seed);
    for (int i = 0; i < HIST_BINS; i++) hist[i] = 0;
    for (int i = 0; i < FAULT_N; i++) begin
      events_sent[i] = 0;
      pulses_seen[i] = 0;
    end
    ref_k             = 0;
    tick_num_next     = 8'd1;
    bundle_next       = '0;
    pri_time          = '0;
    src_time          = '0;
    on_secondary      = 1'b0;
    span              = 1'b0;
    ref_lost          = 1'b0;
    ref_lost_model    = 1'b0;
    span_model        = 1'b1;
    src_valid         = 1'b0;
    src_stale         = 1'b0;
    last_tick_known   = 1'b0;
    last_tick_num     = '0;
    sys_faults        = '0;
    sys_lost          = 1'b0;
    act_prev          = '0;
    rst_ref_pin_n     = 1'b0;
    rst_sys_pin_n     = 1'b0;
    sys_disturb_until = 400.0;
    $display("scenario %s seed %0d", scenario, seed);

    #(100.0);
    rst_ref_pin_n  = 1'b1;
    ref_pin_change = $realtime;
    #(37.0);
    rst_sys_pin_n  = 1'b1;
    sys_pin_change = $realtime;

    case (scenario)
      "nominal": begin
        run_ns(60_000.0);
      end
      "ppm": begin
        set_ppm(30_000.0, 0.0);
        run_ns(20_000.0);
        set_ppm(-30_000.0, 0.0);
        run_ns(20_000.0);
        set_ppm(0.0, 30_000.0);
        run_ns(20_000.0);
        set_ppm(0.0, -30_000.0);
        run_ns(20_000.0);
        set_ppm(30_000.0, -30_000.0);
        run_ns(20_000.0);
        set_ppm(-30_000.0, 30_000.0);
        run_ns(20_000.0);
        set_ppm(-30_000.0, 0.0);
        u_osc_sys.set_ramp(3_000.0);
        run_ns(20_000.0);
        set_ppm(0.0, 30_000.0);
        u_osc_ref.set_ramp(-3_000.0);
        run_ns(20_000.0);
      end
      "jitter": begin
        jitter_tolerance = 4.0 * 0.060 / SYS_PERIOD_NS;
        u_osc_sys.set_jitter_bound(60.0);
        u_osc_ref.set_jitter_bound(250.0);
        set_ppm(0.0, 0.0);
        run_ns(20_000.0);
        set_ppm(30_000.0, -30_000.0);
        run_ns(20_000.0);
        set_ppm(-30_000.0, 30_000.0);
        run_ns(20_000.0);
        u_osc_sys.set_jitter_rms(10.0);
        u_osc_ref.set_jitter_rms(40.0);
        set_ppm(0.0, 0.0);
        run_ns(20_000.0);
        set_ppm(30_000.0, 30_000.0);
        run_ns(20_000.0);
      end
      "stall": begin
        check_latency_mean = 1'b0;
        for (int i = 0; i < 12; i++) begin
          run_ns(rand_range(1_000.0, 4_000.0));
          sys_stall(rand_range(1.0, 600.0));
          run_ns(rand_range(1_000.0, 4_000.0));
          ref_stall(rand_range(5.0, 2_000.0));
        end
        set_ppm(30_000.0, -30_000.0);
        for (int i = 0; i < 6; i++) begin
          run_ns(rand_range(1_000.0, 4_000.0));
          sys_stall(rand_range(1.0, 60.0));
          run_ns(rand_range(1_000.0, 4_000.0));
          ref_stall(rand_range(5.0, 100.0));
        end
        run_ns(3_000.0);
      end
      "reset": begin
        check_latency_mean = 1'b0;
        for (int i = 0; i < 10; i++) begin
          run_ns(rand_range(2_000.0, 5_000.0));
          sys_reset_pulse(rand_range(1.0, 300.0));
          run_ns(rand_range(2_000.0, 5_000.0));
          ref_reset_pulse(rand_range(1.0, 300.0));
        end
        set_ppm(-30_000.0, 30_000.0);
        for (int i = 0; i < 4; i++) begin
          run_ns(rand_range(2_000.0, 5_000.0));
          sys_reset_pulse(rand_range(1.0, 50.0));
          ref_reset_pulse(rand_range(1.0, 50.0));
        end
        run_ns(3_000.0);
      end
      "stall_reset": begin
        check_latency_mean = 1'b0;
        foreach (stall_lengths[i]) begin
          // the reset starts in the stall and the stall ends inside it
          run_ns(2_000.0);
          fork
            sys_stall(stall_lengths[i]);
            begin
              run_ns(stall_lengths[i] / 2.0);
              ref_reset_pulse(stall_lengths[i] / 2.0 + 150.0);
            end
          join
          // the reset starts before the stall and the stall ends inside it
          run_ns(2_000.0);
          fork
            ref_reset_pulse(stall_lengths[i] + 140.0);
            begin
              run_ns(40.0);
              sys_stall(stall_lengths[i]);
            end
          join
          // the stall ends 30 ns after the reset
          run_ns(2_000.0);
          fork
            ref_reset_pulse(stall_lengths[i] + 10.0);
            begin
              run_ns(40.0);
              sys_stall(stall_lengths[i]);
            end
          join
          // the reset lies inside the stall
          run_ns(2_000.0);
          fork
            sys_stall(stall_lengths[i]);
            begin
              run_ns(10.0);
              ref_reset_pulse(stall_lengths[i] - 40.0);
            end
          join
        end
        run_ns(3_000.0);
        check(stall_pulses == 4 * $size(stall_lengths), $sformatf(
              "%0d stall pulses for %0d stalls", stall_pulses, 4 * $size(stall_lengths)));
      end
      "stall_wrap": begin
        // Gaps of 1,024 and 2,048 edges and their neighbours, with clk_ref running and with a
        // clk_ref reset over the restart
        check_latency_mean = 1'b0;
        for (int wraps = 1; wraps <= 2; wraps++) begin
          for (int offset = -30; offset <= 30; offset += 5) begin
            run_ns(rand_range(1_000.0, 2_000.0));
            sys_stall(real'(wraps * CYCLE_MOD) * REF_PERIOD_NS + real'(offset) - 2.0);
          end
          for (int offset = -30; offset <= 30; offset += 15) begin
            run_ns(rand_range(1_000.0, 2_000.0));
            fork
              sys_stall(real'(wraps * CYCLE_MOD) * REF_PERIOD_NS + real'(offset) - 2.0);
              begin
                run_ns(real'(wraps * CYCLE_MOD) * REF_PERIOD_NS - 300.0);
                ref_reset_pulse(450.0);
              end
            join
          end
        end
        run_ns(3_000.0);
        check(stall_pulses == 2 * (13 + 5), $sformatf(
              "%0d stall pulses for %0d stalls", stall_pulses, 2 * (13 + 5)));
        check(wrap_gaps[0] > 0 && wrap_gaps[1] > 0 && wrap_gaps[2] > 0, $sformatf(
              "gaps of 1,024k - 1, 1,024k and 1,024k + 1 edges: %0d %0d %0d", wrap_gaps[0],
              wrap_gaps[1], wrap_gaps[2]));
      end
      "kept": begin
        check_latency_mean = 1'b0;
        run_ns(2_000.0);
        set_vote(VOTE_FIXED, NET_ADMITTED, 1'b1, 1'b0);
        run_ns(2_000.0);
        kept_expect(NET_ADMITTED, 1'b1, 1'b0, "bundles with vote_valid");
        set_vote(VOTE_NONE, NET_QUALIFY, 1'b0, 1'b1);
        run_ns(2_000.0);
        kept_expect(NET_ADMITTED, 1'b1, 1'b0, "bundles without vote_valid");
        ref_reset_pulse(300.0);
        run_ns(2_000.0);
        kept_expect(NET_ADMITTED, 1'b1, 1'b0, "a clk_ref reset");
        ref_stall(1_500.0);
        run_ns(2_000.0);
        kept_expect(NET_ADMITTED, 1'b1, 1'b0, "a clk_ref stall");
        fork
          ref_reset_pulse(400.0);
          begin
            run_ns(100.0);
            ref_stall(600.0);
          end
        join
        run_ns(2_000.0);
        kept_expect(NET_ADMITTED, 1'b1, 1'b0, "a clk_ref stall inside a clk_ref reset");
        set_vote(VOTE_FIXED, NET_EXCLUDED, 1'b0, 1'b1);
        run_ns(2_000.0);
        kept_expect(NET_EXCLUDED, 1'b0, 1'b1, "new levels with vote_valid");
        set_vote(VOTE_NONE, NET_ADMITTED, 1'b1, 1'b1);
        sys_reset_pulse(100.0);
        run_ns(2_000.0);
        kept_expect(NET_OFF, 1'b0, 1'b0, "a clk_sys reset");
        set_vote(VOTE_RANDOM, NET_OFF, 1'b0, 1'b0);
        run_ns(20_000.0);
      end
      "events": begin
        check_latency_mean = 1'b0;
        run_ns(20_000.0);
        event_checks();
      end
      "corr": begin
        check_latency_mean = 1'b0;
        run_ns(2_000.0);
        corr_checks();
        run_ns(20_000.0);
      end
      default: begin
        fail($sformatf("unknown scenario %s", scenario));
      end
    endcase

    // Fault events: exact in undisturbed runs, never more pulses than events and resends
    random_faults = 1'b0;
    run_ns(500.0);
    for (int b = 0; b < FAULT_N; b++) begin
      if (scenario inside {"nominal", "ppm", "jitter"}) begin
        check(pulses_seen[b] == events_sent[b], $sformatf(
              "fault %0d: %0d pulses for %0d events", b, pulses_seen[b], events_sent[b]));
      end else begin
        check(pulses_seen[b] <= events_sent[b] + ref_resets, $sformatf(
              "fault %0d: %0d pulses for %0d events", b, pulses_seen[b], events_sent[b]));
      end
    end
    $display("fault events sent %0d, pulses seen %0d", sum_events(), all_pulses());

    // Pairs still owed
    foreach (expect_snaps[i]) begin
      expect_snaps[i] = marked(expect_snaps[i]);
      if (!expect_snaps[i].droppable && !expect_snaps[i].stale && $realtime - expect_snaps[i].t > 5.0 * REF_PERIOD_MAX_NS) begin
        fail($sformatf("snapshot of tick %0d never delivered", expect_snaps[i].value.tick));
      end
    end

    // Latency distribution
    $display("ticks checked %0d, gaps after disturbances %0d, latency samples %0d", ticks_checked,
             gaps_seen, latency_checked);
    if (latency_checked > 0) begin
      $display("latency in sys cycles: min %0.3f max %0.3f mean %0.3f", latency_min, latency_max,
               latency_sum / latency_checked);
      for (int i = 0; i < HIST_BINS; i++) begin
        $display("  %0.1f to %0.1f: %0d", 2.0 + 0.1 * i, 2.1 + 0.1 * i, hist[i]);
      end
      if (check_latency_mean) begin
        check(latency_sum / latency_checked > 2.35 && latency_sum / latency_checked < 2.65,
              "mean tick latency is not near 2.5 sys cycles");
      end
    end
    $display("snapshots checked %0d, level checks %0d, activity checks %0d, checks %0d",
             snaps_checked, levels_checked, act_checked, checks);
    $display("stall pulses %0d, expected %0d, stall checks %0d", stall_pulses, stalls_expected,
             stall_checks);
    $display("kept vote level checks %0d", kept_checks);
    $display("correction flags %0d in %0d checks", corr_flags, corr_flag_checks);
    $display("gaps of 1,024k - 1, 1,024k and 1,024k + 1 edges: %0d %0d %0d", wrap_gaps[0],
             wrap_gaps[1], wrap_gaps[2]);
    check(stall_checks > 1000, "too few stall pulse checks");
    check(corr_flags > 0, "no correction flag raised");
    check(ticks_checked > 1000, "too few ticks observed");
    check(snaps_checked > 50, "too few snapshots delivered");
    check(act_checked > 100, "too few activity code checks");
    check(latency_checked > 100 || !check_latency_mean, "too few latency samples");

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: %0d checks", checks);
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule

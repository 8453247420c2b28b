// Unit test of the vote against its cycle model
module tb_vote;
  import wtb_pkg::*;
  import wtb_seed_pkg::*;
  import vote_model_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 64'd2_000_000;

  int checks = 0;
  int errors = 0;
  longint unsigned cycle = 0;
  string test;

  function automatic void check(bit ok, string what);
    checks += 1;
    errors += int'(!ok);
    if (!ok && errors <= 40) $display("ERROR: %s (cycle %0d)", what, cycle);
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  initial forever #10 clk = !clk;

  wtb_cfg_if cfg_if ();
  wtb_net_if net_if ();
  wtb_vote_if vote_if ();
  wtb_ref_stat_if stat_if ();

  cfg_t       cfg;
  logic       cfg_load = 1'b0;
  logic       set_reload = 1'b0;
  net_state_e kept = NET_OFF;
  logic       det_fast = 1'b0;
  logic       det_slow = 1'b0;
  logic       det_phase = 1'b0;
  logic       xc_band = 1'b0;
  logic       excursion_in = 1'b0;
  logic       fault_fast;
  logic       fault_slow;
  logic       fault_phase;
  logic       fault_band;
  logic       ref_outlier;
  logic       net_outlier;
  logic       net_lost;
  logic       sec_distrusted;
  logic       pri_blamed;
  logic       excursion_out;
  logic       vote_valid;
  net_state_e net_state;

  assign cfg_if.active = cfg;
  assign cfg_if.load   = cfg_load;

  wtb_vote dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg_if.dst),
      .set_reload       (set_reload),
      .net_state_kept   (kept),
      .net              (net_if.sink),
      .check            (vote_if.vote),
      .det_fast         (det_fast),
      .det_slow         (det_slow),
      .det_phase        (det_phase),
      .xc_band          (xc_band),
      .excursion_tgl_in (excursion_in),
      .fault_fast       (fault_fast),
      .fault_slow       (fault_slow),
      .fault_phase      (fault_phase),
      .fault_band       (fault_band),
      .ref_outlier      (ref_outlier),
      .net_outlier      (net_outlier),
      .net_lost         (net_lost),
      .sec_distrusted   (sec_distrusted),
      .pri_blamed       (pri_blamed),
      .excursion_tgl_out(excursion_out),
      .vote_valid       (vote_valid),
      .net_state        (net_state),
      .stat             (stat_if.vote)
  );

  // Stimulus of the coming cycle. Levels and values hold, pulses last one cycle.
  vote_model model;
  vote_in_t  stim;
  vote_out_t got;
  vote_out_t want;

  task automatic drive();
    stim.net_enable = cfg.net_enable;
    stim.net_rearm = cfg.net_rearm;
    stim.off[KIND_FAST] = cfg.net_fast_off;
    stim.off[KIND_SLOW] = cfg.net_slow_off;
    stim.off[KIND_PHASE] = cfg.net_phase_off;
    stim.slow_win = cfg.det_slow_win;
    stim.fast_win = cfg.det_fast_win;
    cfg_load = stim.load;
    set_reload = stim.set_reload;
    kept = stim.kept;
    det_fast = stim.det[KIND_FAST];
    det_slow = stim.det[KIND_SLOW];
    det_phase = stim.det[KIND_PHASE];
    xc_band = stim.band;
    excursion_in = stim.excursion_tgl;
    net_if.sample_valid = 1'b0;
    net_if.sample_tick = '0;
    net_if.sample_time = '0;
    net_if.sample_net_valid = 1'b0;
    net_if.net_valid = stim.net_valid;
    net_if.lost = stim.lost;
    net_if.in_reset = stim.in_reset;
    vote_if.eval = stim.eval;
    vote_if.slot_counted = stim.slot_counted;
    vote_if.sample_missing = stim.sample_missing;
    for (int k = 0; k < NET_KINDS; k++) begin
      vote_if.nr_val[k] = NET_DEV_W'(stim.nr[k]);
      vote_if.pn_val[k] = NET_DEV_W'(stim.pn[k]);
      vote_if.nr_over_on[k] = stim.nr_over_on[k];
      vote_if.pn_over_on[k] = stim.pn_over_on[k];
      vote_if.nr_conf[k] = stim.nr_conf[k];
      vote_if.pn_conf[k] = stim.pn_conf[k];
    end
  endtask

  function automatic void sample (output vote_out_t o);
    o.fault[KIND_FAST] = fault_fast;
    o.fault[KIND_SLOW] = fault_slow;
    o.fault[KIND_PHASE] = fault_phase;
    o.fault[KIND_BAND] = fault_band;
    o.ref_outlier = ref_outlier;
    o.net_outlier = net_outlier;
    o.net_lost = net_lost;
    o.sec_distrusted = sec_distrusted;
    o.pri_blamed = pri_blamed;
    o.excursion_tgl = excursion_out;
    o.vote_valid = vote_valid;
    o.state = net_state;
    o.restart = vote_if.restart;
    o.net_status = stat_if.net_status;
    o.vote_blames = stat_if.vote_blames;
    o.vote_net = stat_if.vote_net;
  endfunction

  function automatic void compare();
    for (int k = 0; k < EPISODE_KINDS; k++) begin
      check(got.fault[k] == want.fault[k], $sformatf(
            "gated fault %0d is %0d, model %0d", k + 3, got.fault[k], want.fault[k]));
    end
    check(got.ref_outlier == want.ref_outlier, $sformatf("fault 26 is %0d", got.ref_outlier));
    check(got.net_outlier == want.net_outlier, $sformatf("fault 27 is %0d", got.net_outlier));
    check(got.net_lost == want.net_lost, $sformatf("fault 28 is %0d", got.net_lost));
    check(got.sec_distrusted == want.sec_distrusted, "sec_distrusted");
    check(got.pri_blamed == want.pri_blamed, "pri_blamed");
    check(got.excursion_tgl == want.excursion_tgl, "excursion toggle");
    check(got.vote_valid == want.vote_valid, "vote_valid");
    check(got.state == want.state, $sformatf(
          "state %s, model %s", got.state.name(), want.state.name()));
    check(got.restart == want.restart, "restart");
    check(got.net_status == want.net_status, $sformatf(
          "NET_STATUS %08h, model %08h", got.net_status, want.net_status));
    check(got.vote_blames == want.vote_blames, $sformatf(
          "VOTE_BLAMES %08h, model %08h", got.vote_blames, want.vote_blames));
    check(got.vote_net == want.vote_net, $sformatf(
          "VOTE_NET %08h, model %08h", got.vote_net, want.vote_net));
  endfunction

  // One clk_ref cycle: drive, compare the outputs with the model, clock edge. The inputs are
  // driven again after the edge, so that a test reads the outputs of the coming cycle.
  task automatic step(int unsigned n = 1);
    repeat (n) begin
      drive();
      #1;
      sample (got);
      if (rst_n) begin
        model.evaluate(stim, want);
        compare();
      end
      @(posedge clk);
      #1;
      if (rst_n) model.commit(stim);
      cycle++;
      stim.eval = 0;
      stim.load = 0;
      stim.set_reload = 0;
      drive();
      #1;
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    stim.eval = 0;
    stim.load = 0;
    stim.set_reload = 0;
    drive();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model.reset();
  endtask

  // Stimulus helpers
  task automatic load(cfg_t next);
    cfg = next;
    stim.load = 1;
    step();
  endtask

  task automatic reload(net_state_e kept_state);
    stim.kept = kept_state;
    stim.set_reload = 1;
    step();
  endtask

  task automatic values(int nr_fast, int pn_fast, int nr_slow = 0, int pn_slow = 0,
                        int nr_phase = 0, int pn_phase = 0);
    stim.nr[KIND_FAST]  = nr_fast;
    stim.pn[KIND_FAST]  = pn_fast;
    stim.nr[KIND_SLOW]  = nr_slow;
    stim.pn[KIND_SLOW]  = pn_slow;
    stim.nr[KIND_PHASE] = nr_phase;
    stim.pn[KIND_PHASE] = pn_phase;
  endtask

  task automatic evaluate(bit counted = 1, bit over = 0);
    stim.eval = 1;
    stim.slot_counted = counted;
    stim.nr_over_on[KIND_SLOW] = over;
    step();
    stim.nr_over_on[KIND_SLOW] = 0;
  endtask

  task automatic level(int kind, bit value);
    if (kind == KIND_BAND) stim.band = value;
    else stim.det[kind] = value;
    step();
  endtask

  function automatic int unsigned window_evals();
    return 1 << (cfg.det_slow_win - 10);
  endfunction

  // Enable the network input and run a clean qualify
  task automatic admit();
    cfg_t next;
    next = cfg;
    next.net_enable = 1'b1;
    if (net_state == NET_ADMITTED) return;
    if (net_state == NET_OFF) load(next);
    check(net_state == NET_QUALIFY, $sformatf("state %s after enabling", net_state.name()));
    // The evaluation right after the enabling load still counts against the window of the
    // set before it, so a smaller new window can take one evaluation more
    for (int n = 0; n < window_evals(); n++) begin
      check(net_state == NET_QUALIFY, "admitted before a whole slow window");
      evaluate();
      step(2);
    end
    if (net_state == NET_QUALIFY) begin
      evaluate();
      step(2);
    end
    check(net_state == NET_ADMITTED, $sformatf("state %s after qualify", net_state.name()));
  endtask

  task automatic clear_stim();
    stim = '{default: 0, kept: NET_OFF};
    stim.net_valid = 1;
  endtask

  task automatic expect_blame(int kind, bit on_reference, string what);
    bit fault_k;
    fault_k = (kind == KIND_FAST) ? fault_fast : (kind == KIND_SLOW) ? fault_slow :
        (kind == KIND_PHASE) ? fault_phase : fault_band;
    check(fault_k == !on_reference && ref_outlier == on_reference, $sformatf(
          "%s: fault %0d is %0d, fault 26 is %0d", what, kind + 3, fault_k, ref_outlier));
  endtask

  // Directed tests
  task automatic test_det_blame();
    cfg.det_slow_win = 5'd11;
    values(500, 10);
    level(KIND_FAST, 1);
    expect_blame(KIND_FAST, 0, "fast while off");
    step(3);
    expect_blame(KIND_FAST, 0, "fast held while off");
    level(KIND_FAST, 0);
    admit();

    // NR above its off-threshold and above PN, in the rise cycle
    stim.det[KIND_FAST] = 1;
    drive();
    #1 check(ref_outlier && !fault_fast, "fast not blamed on the reference in the rise cycle");
    step(4);
    values(0, 900);
    step(2);
    expect_blame(KIND_FAST, 1, "fast held after the values turned");
    level(KIND_FAST, 0);
    check(!ref_outlier && !sec_distrusted, "distrust stays after the fall");

    values(0, 0, 150, 0);
    level(KIND_SLOW, 1);
    expect_blame(KIND_SLOW, 1, "slow with NR below off but above PN");
    level(KIND_SLOW, 0);
    values(0, 0, 150, -151);
    level(KIND_SLOW, 1);
    expect_blame(KIND_SLOW, 0, "slow with |NR| one below |PN|");
    level(KIND_SLOW, 0);
    values(0, 0, 0, 0, 400, -500);
    level(KIND_PHASE, 1);
    expect_blame(KIND_PHASE, 0, "phase with |NR| below |PN|");
    level(KIND_PHASE, 0);
    values(0, 0, 0, 0, -800, 100);
    level(KIND_PHASE, 1);
    expect_blame(KIND_PHASE, 1, "phase with negative NR");
    level(KIND_PHASE, 0);
    values(300, -300);
    level(KIND_FAST, 1);
    expect_blame(KIND_FAST, 0, "fast with |NR| equal to |PN|");
    level(KIND_FAST, 0);
    values(104, 0);
    level(KIND_FAST, 1);
    expect_blame(KIND_FAST, 1, "fast one above its off-threshold");
    level(KIND_FAST, 0);
    values(103, 0);
    level(KIND_FAST, 1);
    expect_blame(KIND_FAST, 1, "fast at its off-threshold, no threshold for a detector episode");
    level(KIND_FAST, 0);
  endtask

  // Band stimulus helpers. The values hold between evaluations, as the network checks hold them.
  task automatic evaluate_with(int nr_fast, int pn_fast, int nr_slow = 0, int pn_slow = 0,
                               int nr_phase = 0, int pn_phase = 0);
    values(nr_fast, pn_fast, nr_slow, pn_slow, nr_phase, pn_phase);
    evaluate();
  endtask

  // Outputs of the coming cycle without a clock edge
  task automatic settle_inputs();
    drive();
    #1;
  endtask

  // Fault 6 and the band's fault-26 bit (NET_STATUS bit 15) of the coming cycle
  function automatic bit band_ref_bit();
    return stat_if.net_status[12+KIND_BAND];
  endfunction

  task automatic expect_band(bit on_reference, string what);
    check(
        fault_band == !on_reference && band_ref_bit() == on_reference &&
              ref_outlier == on_reference,
        $sformatf("%s: fault 6 is %0d, fault 26 is %0d", what, fault_band, ref_outlier));
  endtask

  task automatic expect_band_pending(string what);
    check(!fault_band && !ref_outlier && stat_if.net_status[6], $sformatf(
          "%s: fault 6 %0d, fault 26 %0d, pending %0d",
          what,
          fault_band,
          ref_outlier,
          stat_if.net_status[6]
          ));
  endtask

  // Rise of the band in the coming cycle, with the decision expected in the rise cycle
  task automatic band_rise_decided(bit on_reference, string what);
    stim.band = 1;
    settle_inputs();
    expect_band(on_reference, what);
    step();
    expect_band(on_reference, {what, ", held"});
  endtask

  // Rise of the band in the coming cycle, with no decision in the rise cycle
  task automatic band_rise_pending(string what);
    stim.band = 1;
    settle_inputs();
    check(!fault_band && !ref_outlier, $sformatf("%s: decided in the rise cycle", what));
    step();
    expect_band_pending(what);
  endtask

  task automatic band_fall();
    stim.band = 0;
    step();
    step();
  endtask

  task automatic test_band();
    logic [31:0] blames_before;
    longint unsigned rise_cycle;
    cfg.det_fast_win = 5'd10;
    cfg.det_slow_win = 5'd13;
    values(0, 0);
    level(KIND_BAND, 1);
    expect_band(0, "band while off");
    level(KIND_BAND, 0);
    admit();

    // At the rise: a 300 ppm clk_ref step whose fast value is 30 ns above the scaled slow value
    evaluate_with(38, 4, 64, 30);
    band_rise_decided(1, "reference at the rise from the rate change of NR");
    evaluate_with(0, 0);
    expect_band(1, "reference held over a calm evaluation");
    band_fall();
    check(!ref_outlier && !sec_distrusted, "distrust after the fall");

    evaluate_with(0, 0, 0, 0, 3, -40);
    band_rise_decided(0, "primary at the rise from the phase of PN");
    band_fall();

    evaluate_with(0, 0, -200, 30);
    band_rise_decided(1, "reference at the rise from the slow value of NR");
    band_fall();

    // The in-tolerance offset alone is no evidence: 8 ns per fast window, 64 per slow window
    evaluate_with(8, -8, 64, -64, 5, -5);
    band_rise_pending("offset only at the rise");

    // Reference at the next evaluation, a 0.5% clk_ref step
    step(200);
    expect_band_pending("before the next evaluation");
    values(110, -3, 150, -60, 106, 2);
    stim.eval = 1;
    settle_inputs();
    expect_band(1, "reference at the next evaluation");
    step();
    step(5);
    expect_band(1, "reference held");
    band_fall();

    // Primary at the next evaluation: a corrupted timer value moves no rate
    evaluate_with(9, 7, 70, 60, -6, 8);
    band_rise_pending("rate-free phase fault at the rise");
    step(29);
    expect_band_pending("rate-free phase fault before the evaluation");
    evaluate_with(-1, 10, 60, 70, -2, 6);
    expect_band(0, "primary for a rate-free phase fault");
    step(3);
    expect_band(0, "primary held");
    band_fall();

    // Primary at the next evaluation: both series deviate, or only PN
    evaluate_with(0, 0);
    stim.band = 1;
    step();
    expect_band_pending("calm rise");
    evaluate_with(60, -60);
    expect_band(0, "primary when both series deviate");
    band_fall();
    stim.band = 1;
    step();
    expect_band_pending("both series deviate at the rise");
    evaluate();
    expect_band(0, "primary at the next evaluation when both series deviate");
    band_fall();
    evaluate_with(0, 0);
    stim.band = 1;
    step();
    evaluate_with(0, 5, 0, 250);
    expect_band(0, "primary at the next evaluation from the slow value of PN");
    band_fall();

    // Thresholds: the rate change needs more than 14 + (14 >> 3) = 15 ns, the phase more
    // than 14 ns
    evaluate_with(15, 0, 0, 0, -14, 0);
    band_rise_pending("evidence at the noise floor");
    evaluate_with(-16, 0);
    expect_band(1, "rate change one above its noise floor");
    band_fall();
    evaluate_with(21, 0, 167, 0);
    band_rise_pending("slow value at its OFF threshold");
    evaluate_with(0, 0, 0, 0, 15, 0);
    expect_band(1, "phase one above the noise floor");
    band_fall();

    // Below the floor, the series with the larger rate change carries their sum once the sum
    // is above 16 + (16 >> 3) = 18 ns. Opposite rate changes, such as a network clock that
    // moved, cancel in the sum.
    evaluate_with(10, 8);
    band_rise_pending("sum of the rate changes at its floor");
    evaluate_with(11, 8);
    expect_band(1, "NR carries the sum of the rate changes");
    band_fall();
    evaluate_with(0, 0);
    band_rise_pending("calm rise before a PN rate change");
    evaluate_with(-8, -11);
    expect_band(0, "PN carries the sum of the rate changes");
    band_fall();
    evaluate_with(-11, -8);
    band_rise_decided(1, "reference at the rise from the sum of the rate changes");
    band_fall();
    evaluate_with(11, -11);
    band_rise_pending("opposite rate changes");
    evaluate_with(13, -13);
    expect_band(0, "primary for opposite rate changes");
    band_fall();

    // The scaled slow value rounds towards minus infinity: -9 >>> 3 is -2, so 13 - (-2) = 15
    evaluate_with(13, 0, -9, 0);
    band_rise_pending("rate change of 15 after rounding");
    evaluate_with(14, 0, -9, 0);
    expect_band(1, "rate change of 16 after rounding");
    band_fall();

    // Fall before the decision, decided by the rule and raised for that cycle only
    evaluate_with(0, 0);
    blames_before = stat_if.vote_blames;
    stim.band = 1;
    step(4);
    expect_band_pending("short excursion");
    stim.band = 0;
    settle_inputs();
    expect_band(0, "primary at the fall");
    step();
    check(!fault_band && !ref_outlier, "fault 6 longer than the fall cycle");
    check(stat_if.vote_blames == blames_before + 32'd1, $sformatf(
          "VOTE_BLAMES %08h after a primary decision at the fall", stat_if.vote_blames));
    step();

    blames_before = stat_if.vote_blames;
    stim.band = 1;
    step(7);
    values(120, 0, 0, 0, 110, 0);
    stim.eval = 1;
    stim.band = 0;
    settle_inputs();
    expect_band(1, "reference at a fall in the cycle of the evaluation");
    check(sec_distrusted, "secondary not distrusted in the decision cycle at the fall");
    step();
    check(!fault_band && !ref_outlier && !sec_distrusted, "fault 26 longer than the fall cycle");
    check(stat_if.vote_blames == blames_before + 32'h0001_0000, $sformatf(
          "VOTE_BLAMES %08h after a reference decision at the fall", stat_if.vote_blames));
    step();

    // A one-cycle excursion decided at the rise raises its fault for that cycle only
    evaluate_with(30, 0);
    stim.band = 1;
    settle_inputs();
    expect_band(1, "one-cycle excursion at the rise");
    step();
    stim.band = 0;
    settle_inputs();
    check(!fault_band && !ref_outlier, "fault after a one-cycle excursion decided at the rise");
    step();

    // Bound: a rise just after an evaluation waits for the next one, one slot later
    evaluate_with(0, 0);
    stim.band = 1;
    step();
    rise_cycle = cycle - 1;
    step((1 << SLOT_TICKS_LOG2) - 2);
    expect_band_pending("one slot after the evaluation before the rise");
    values(0, 0);
    stim.eval = 1;
    settle_inputs();
    expect_band(0, "decision at the next evaluation");
    check(cycle - rise_cycle <= (1 << SLOT_TICKS_LOG2) + 16, $sformatf(
          "decision %0d cycles after the rise", cycle - rise_cycle));
    step();
    band_fall();

    // The state leaves admitted while the decision is pending
    evaluate_with(0, 0);
    level(KIND_BAND, 1);
    stim.lost = 1;
    settle_inputs();
    check(!fault_band && net_state == NET_ADMITTED, "band decided before the state left admitted");
    step();
    check(net_state == NET_QUALIFY, "network loss left the state admitted");
    expect_band(0, "band in the first cycle out of admitted");
    stim.lost = 0;
    step(2);
    expect_band(0, "band after the state left admitted");
    level(KIND_BAND, 0);
    step(2);
  endtask

  task automatic test_blame_held();
    cfg_t next;
    cfg.det_slow_win = 5'd10;
    admit();
    values(600, 0);
    level(KIND_FAST, 1);
    expect_blame(KIND_FAST, 1, "fast");
    values(0, 0, 300, 5);
    level(KIND_BAND, 1);
    evaluate();
    expect_blame(KIND_BAND, 1, "band");

    // exclusion
    stim.nr_conf[KIND_SLOW] = 1;
    stim.pn_conf[KIND_SLOW] = 1;
    step();
    check(net_state == NET_EXCLUDED && net_outlier, "not excluded");
    stim.nr_conf[KIND_SLOW] = 0;
    stim.pn_conf[KIND_SLOW] = 0;
    step(2);
    check(ref_outlier && !fault_fast && !fault_band, "blame lost at the exclusion");

    // network reset and loss
    stim.in_reset = 1;
    stim.lost = 1;
    step(5);
    check(ref_outlier && !fault_fast && !fault_band && net_lost, "blame lost in a network reset");
    stim.in_reset = 0;
    stim.lost = 0;

    // new thresholds, then disable
    next = cfg;
    next.net_fast_off = 16'd2000;
    next.net_slow_off = 16'd2000;
    load(next);
    step(2);
    check(ref_outlier && !fault_fast, "blame lost at a threshold load");
    next.net_enable = 1'b0;
    load(next);
    step(2);
    check(net_state == NET_OFF, "disable did not turn the vote off");
    check(ref_outlier && !fault_fast && !fault_band, "blame lost at the disable");
    level(KIND_FAST, 0);
    check(ref_outlier, "band blame lost when fast fell");
    level(KIND_BAND, 0);
    check(!ref_outlier && !sec_distrusted, "distrust after both fell");

    // a primary blame from qualify holds through admission
    next.net_enable   = 1'b1;
    next.net_fast_off = 16'd103;
    next.net_slow_off = 16'd167;
    load(next);
    values(600, 0);
    level(KIND_FAST, 1);
    admit();
    step(3);
    expect_blame(KIND_FAST, 0, "primary blame after admission");
    level(KIND_FAST, 0);
  endtask

  task automatic clear_conf();
    for (int k = 0; k < NET_KINDS; k++) begin
      stim.nr_conf[k] = 0;
      stim.pn_conf[k] = 0;
    end
  endtask

  task automatic test_blame_move();
    logic [31:0] blames_before;
    cfg_t next;
    cfg.det_slow_win = 5'd10;
    admit();

    // A reference fault, then its tail: NR drains and its check clears while the level holds
    values(-500, 8);
    stim.nr_conf[KIND_FAST] = 1;
    level(KIND_FAST, 1);
    expect_blame(KIND_FAST, 1, "fast episode of a reference fault");
    evaluate_with(-200, 6);
    evaluate_with(-60, 5);
    stim.nr_conf[KIND_FAST] = 0;
    evaluate_with(-4, 7);
    evaluate_with(0, 3);
    expect_blame(KIND_FAST, 1, "reference blame held over the drained tail");

    // Confirmed PN evidence that is not larger, and larger evidence between evaluations
    stim.pn_conf[KIND_FAST] = 1;
    evaluate_with(-300, 300);
    expect_blame(KIND_FAST, 1, "PN confirmed at the size of NR");
    values(-10, -300);
    step(5);
    expect_blame(KIND_FAST, 1, "PN evidence between evaluations");

    // A confirmed NR check of the same kind, as a network fault gives, is no evidence
    stim.nr_conf[KIND_FAST] = 1;
    evaluate();
    expect_blame(KIND_FAST, 1, "PN evidence with the NR check of its kind confirmed");
    stim.nr_conf[KIND_FAST] = 0;

    // The move, in the cycle of the evaluation
    blames_before = stat_if.vote_blames;
    stim.eval = 1;
    settle_inputs();
    check(fault_fast && !ref_outlier && !sec_distrusted && pri_blamed &&
          !stat_if.net_status[12+KIND_FAST], $sformatf(
          "move at the evaluation: fault 3 %0d, fault 26 %0d, distrusted %0d, blamed %0d",
          fault_fast, ref_outlier, sec_distrusted, pri_blamed));
    step();
    expect_blame(KIND_FAST, 0, "after the move");
    check(stat_if.vote_blames == blames_before + 32'd1, $sformatf(
          "VOTE_BLAMES %08h after a move", stat_if.vote_blames));

    // Never back to the reference
    stim.pn_conf[KIND_FAST] = 0;
    stim.nr_conf[KIND_FAST] = 1;
    evaluate_with(-900, 0);
    step(3);
    expect_blame(KIND_FAST, 0, "moved blame against later NR evidence");
    clear_conf();
    level(KIND_FAST, 0);
    check(!fault_fast && !ref_outlier && !pri_blamed, "fault after the moved episode fell");

    // A slow and a band episode blamed on the reference move together on evidence of the fast
    // kind, while PN of the slow kind is still the smaller
    values(-100, 0, -400, 20);
    level(KIND_SLOW, 1);
    expect_blame(KIND_SLOW, 1, "slow episode of a reference fault");
    band_rise_decided(1, "band episode of a reference fault");
    blames_before = stat_if.vote_blames;
    values(-10, 250, -400, 20);
    stim.pn_conf[KIND_FAST] = 1;
    stim.eval = 1;
    settle_inputs();
    check(fault_slow && fault_band && !ref_outlier && !sec_distrusted &&
          stat_if.net_status[15:12] == 4'b0000, $sformatf(
          "slow and band moved together: faults 4 %0d 6 %0d 26 %0d, NET_STATUS %08h",
          fault_slow, fault_band, ref_outlier, stat_if.net_status));
    step();
    check(stat_if.vote_blames == blames_before + 32'd2, $sformatf(
          "VOTE_BLAMES %08h after two moves", stat_if.vote_blames));
    stim.band = 0;
    step();
    level(KIND_SLOW, 0);
    check(!pri_blamed && !ref_outlier, "faults after the moved episodes fell");

    // A rise in a cycle with evidence is decided on the primary and counted once
    blames_before = stat_if.vote_blames;
    values(0, 300, 0, 0, -500, 10);
    stim.det[KIND_PHASE] = 1;
    stim.eval = 1;
    settle_inputs();
    check(fault_phase && !ref_outlier, "phase rise with evidence not blamed on the primary");
    step();
    check(stat_if.vote_blames == blames_before + 32'd1, $sformatf(
          "VOTE_BLAMES %08h after a rise with evidence", stat_if.vote_blames));
    clear_conf();
    level(KIND_PHASE, 0);

    // No move while the network source is excluded, lost or off
    values(-600, 0);
    level(KIND_FAST, 1);
    expect_blame(KIND_FAST, 1, "fast before the exclusion");
    stim.nr_conf[KIND_SLOW] = 1;
    stim.pn_conf[KIND_SLOW] = 1;
    step();
    clear_conf();
    check(net_state == NET_EXCLUDED, "not excluded");
    stim.pn_conf[KIND_FAST] = 1;
    evaluate_with(0, 400);
    expect_blame(KIND_FAST, 1, "reference blame held while excluded");
    next = cfg;
    next.net_rearm = 1'b1;
    load(next);
    check(net_state == NET_QUALIFY, "re-arm did not qualify");
    next.net_rearm = 1'b0;
    load(next);
    evaluate_with(0, 400);
    expect_blame(KIND_FAST, 1, "reference blame held in qualify");
    next.net_enable = 1'b0;
    load(next);
    evaluate_with(0, 400);
    expect_blame(KIND_FAST, 1, "reference blame held while off");
    clear_conf();
    next.net_enable = 1'b1;
    load(next);
    admit();
    expect_blame(KIND_FAST, 1, "reference blame after the new admission");
    stim.pn_conf[KIND_FAST] = 1;
    evaluate_with(0, 400);
    expect_blame(KIND_FAST, 0, "move after the new admission");
    clear_conf();
    level(KIND_FAST, 0);
  endtask

  task automatic test_admission();
    cfg.det_slow_win = 5'd13;
    evaluate();
    step(2);
    check(net_state == NET_OFF && !vote_if.restart, "left off without a load");
    cfg.net_enable = 1'b1;
    stim.load = 1;
    drive();
    #1 check(net_state == NET_OFF, "state moved before the load edge");
    step();
    check(net_state == NET_QUALIFY && vote_if.restart, "qualify without restart");
    step();
    check(!vote_if.restart, "restart longer than the entry");
    for (int n = 0; n < window_evals() - 2; n++) evaluate();
    evaluate(1, 1);
    for (int n = 0; n < window_evals() - 1; n++) evaluate();
    check(net_state == NET_QUALIFY, "an over-on evaluation did not restart the count");
    evaluate(0);
    check(net_state == NET_QUALIFY, "an uncounted slot counted");
    stim.pn_over_on[KIND_PHASE] = 1;
    evaluate();
    stim.pn_over_on[KIND_PHASE] = 0;
    check(net_state == NET_QUALIFY, "a PN over-on evaluation counted");
    for (int n = 0; n < window_evals() - 1; n++) evaluate();
    check(net_state == NET_QUALIFY, "admitted one evaluation early");
    evaluate();
    check(net_state == NET_ADMITTED, "not admitted after a whole slow window");
  endtask

  task automatic test_net_events();
    cfg.det_slow_win = 5'd10;
    for (int cause = 0; cause < 4; cause++) begin
      admit();
      case (cause)
        0: stim.lost = 1;
        1: stim.in_reset = 1;
        2: stim.net_valid = 0;
        default: begin
          stim.sample_missing = 1;
          evaluate();
          stim.sample_missing = 0;
        end
      endcase
      step();
      check(net_lost && net_state == NET_QUALIFY, $sformatf("cause %0d: no fault 28", cause));
      step(3);
      check(vote_if.restart, $sformatf("cause %0d: restart not held", cause));
      evaluate();
      check(net_state == NET_QUALIFY, $sformatf("cause %0d: admitted during the event", cause));
      stim.lost = 0;
      stim.in_reset = 0;
      stim.net_valid = 1;
      evaluate();
      step(2);
      check(!net_lost && !vote_if.restart, $sformatf("cause %0d: fault 28 stays", cause));
    end
    check(stat_if.vote_net[31:16] == 16'd4, "network lost count");

    // while excluded the state stays
    admit();
    stim.nr_conf[KIND_FAST] = 1;
    stim.pn_conf[KIND_FAST] = 1;
    step();
    stim.nr_conf[KIND_FAST] = 0;
    stim.pn_conf[KIND_FAST] = 0;
    stim.lost = 1;
    step(3);
    check(net_lost && net_state == NET_EXCLUDED, "excluded state left on a network event");
    stim.lost = 0;
    cfg.net_enable = 1'b0;
    stim.load = 1;
    step();
    stim.lost = 1;
    step(3);
    check(!net_lost, "fault 28 while off");
    stim.lost = 0;
    step();
  endtask

  task automatic test_exclusion();
    cfg_t next;
    cfg.det_slow_win = 5'd10;
    admit();
    stim.det[KIND_SLOW] = 1;
    stim.nr_conf[KIND_SLOW] = 1;
    stim.pn_conf[KIND_SLOW] = 1;
    step(3);
    check(net_state == NET_ADMITTED, "excluded while the primary-reference check is set");
    stim.det[KIND_SLOW] = 0;
    step(2);
    check(net_state == NET_EXCLUDED && net_outlier, "not excluded");
    check(stat_if.vote_net[15:0] == 16'd1, "network blame count");
    stim.nr_conf[KIND_SLOW] = 0;
    stim.pn_conf[KIND_SLOW] = 0;
    next = cfg;
    load(next);
    check(net_state == NET_EXCLUDED, "left excluded at a load without re-arm");
    next.net_rearm = 1'b1;
    load(next);
    check(net_state == NET_QUALIFY, "re-arm did not qualify");
    next.net_rearm = 1'b0;
    load(next);
    admit();
    stim.nr_conf[KIND_PHASE] = 1;
    stim.pn_conf[KIND_PHASE] = 1;
    step();
    stim.nr_conf[KIND_PHASE] = 0;
    stim.pn_conf[KIND_PHASE] = 0;
    step(2);
    check(net_state == NET_EXCLUDED, "phase outlier not excluded");
    stim.net_valid = 0;
    step(4);
    check(net_state == NET_EXCLUDED, "left excluded on the fall of net_valid");
    stim.net_valid = 1;
    step();
    check(net_state == NET_QUALIFY, "fall and rise of net_valid did not qualify");
    step(2);

    // an outlier in the cycle of a network event excludes
    admit();
    stim.nr_conf[KIND_FAST] = 1;
    stim.pn_conf[KIND_FAST] = 1;
    stim.in_reset = 1;
    step();
    stim.nr_conf[KIND_FAST] = 0;
    stim.pn_conf[KIND_FAST] = 0;
    check(net_state == NET_EXCLUDED && net_lost, "outlier with a network event not excluded");
    stim.in_reset = 0;
    step(2);
  endtask

  task automatic test_load_cycle();
    cfg_t next;
    cfg.det_slow_win = 5'd10;
    admit();
    values(600, 0);
    next = cfg;
    next.net_enable = 1'b0;
    stim.det[KIND_FAST] = 1;
    load(next);
    expect_blame(KIND_FAST, 1, "rise in the disabling load cycle");
    level(KIND_FAST, 0);
    next.net_enable = 1'b1;
    load(next);
    admit();

    // thresholds before the load, then the new ones
    next = cfg;
    next.net_fast_off = 16'd700;
    stim.det[KIND_FAST] = 1;
    load(next);
    expect_blame(KIND_FAST, 1, "rise with a threshold load");
    level(KIND_FAST, 0);
    level(KIND_FAST, 1);
    expect_blame(KIND_FAST, 1,
                 "rise after the threshold load, no threshold for a detector episode");
    level(KIND_FAST, 0);

    // a band decision at an evaluation in a load cycle takes the slow OFF threshold before it
    values(0, 0);
    level(KIND_BAND, 1);
    values(50, 0, 400, 0);
    next.net_slow_off = 16'd900;
    next.det_slow_win = 5'd12;
    stim.eval = 1;
    load(next);
    expect_blame(KIND_BAND, 1, "band decided in a load cycle");
    level(KIND_BAND, 0);
  endtask

  task automatic test_reload();
    net_state_e states[4] = '{NET_OFF, NET_QUALIFY, NET_ADMITTED, NET_EXCLUDED};
    net_state_e expected;
    for (int enable = 0; enable < 2; enable++) begin
      foreach (states[s]) begin
        reset_dut();
        step(3);
        check(!vote_valid && net_state == NET_OFF, "vote valid before the reload");
        cfg.net_enable = 1'(enable);
        reload(states[s]);
        expected = (enable == 0) ? NET_OFF : (states[s] == NET_OFF) ? NET_QUALIFY : states[s];
        check(vote_valid && net_state == expected, $sformatf(
              "reload of %s with enable %0d gave %s", states[s].name(), enable, net_state.name()));
        check(vote_if.restart == (expected == NET_QUALIFY), "restart after the reload");
        step(2);
      end
    end

    // reload after a stall, over a running state
    reload(NET_ADMITTED);
    check(net_state == NET_ADMITTED, "second reload");

    // a lost clk_net and missing samples of the first two evaluations are no events
    stim.lost = 1;
    step(2);
    check(net_state == NET_ADMITTED && !net_lost, "lost clk_net right after the reload");
    stim.lost = 0;
    stim.sample_missing = 1;
    evaluate();
    step(2);
    evaluate();
    step(2);
    check(net_state == NET_ADMITTED && !net_lost, "missing samples of the first two evaluations");
    evaluate();
    step(2);
    check(net_state == NET_QUALIFY && net_lost, "missing sample of the third evaluation");
    stim.sample_missing = 0;
    reload(NET_ADMITTED);
    reload(NET_EXCLUDED);
    check(net_state == NET_EXCLUDED, "reload over a running state");
  endtask

  task automatic test_counts();
    cfg.det_slow_win = 5'd10;
    admit();
    values(600, 0, 0, 0);
    for (int n = 0; n < 65540; n++) begin
      stim.det[KIND_FAST] = 1;
      stim.det[KIND_SLOW] = 1;
      step();
      stim.det[KIND_FAST] = 0;
      stim.det[KIND_SLOW] = 0;
      step();
      if (n == 99) begin
        check(stat_if.vote_blames == {16'd100, 16'd100}, $sformatf(
              "VOTE_BLAMES %08h after 100 pairs", stat_if.vote_blames));
      end
    end
    check(stat_if.vote_blames == 32'hFFFF_FFFF, "blame counts not saturated");
    stim.nr_conf[KIND_FAST] = 1;
    stim.pn_conf[KIND_FAST] = 1;
    step();
    stim.nr_conf[KIND_FAST] = 0;
    stim.pn_conf[KIND_FAST] = 0;
    for (int n = 0; n < 65540; n++) begin
      stim.lost = 1;
      step();
      stim.lost = 0;
      step();
    end
    check(stat_if.vote_net[31:16] == 16'hFFFF, "lost count not saturated");
    check(stat_if.vote_net[15:0] == 16'd1, "network blame count");

    // network blames: re-arm, admit and exclude again
    cfg.net_rearm = 1'b1;
    for (int n = 1; n < 65540; n++) begin
      stim.load = 1;
      step();
      evaluate();
      stim.nr_conf[KIND_SLOW] = 1;
      stim.pn_conf[KIND_SLOW] = 1;
      step();
      stim.nr_conf[KIND_SLOW] = 0;
      stim.pn_conf[KIND_SLOW] = 0;
      if (n == 999) begin
        check(stat_if.vote_net[15:0] == 16'd1000, $sformatf(
              "network blame count %0d after 1000 exclusions", stat_if.vote_net[15:0]));
      end
    end
    check(net_state == NET_EXCLUDED, "last exclusion");
    check(stat_if.vote_net[15:0] == 16'hFFFF, "network blame count not saturated");
  endtask

  task automatic test_excursion();
    bit out_before;
    cfg.det_slow_win = 5'd10;
    out_before = excursion_out;
    stim.excursion_tgl = !stim.excursion_tgl;
    step(2);
    check(excursion_out != out_before, "excursion not passed");
    admit();
    values(600, 0);
    level(KIND_FAST, 1);
    out_before = excursion_out;
    stim.excursion_tgl = !stim.excursion_tgl;
    step(3);
    stim.excursion_tgl = !stim.excursion_tgl;
    step(3);
    stim.excursion_tgl = !stim.excursion_tgl;
    step(3);
    check(excursion_out == out_before, "excursion passed during distrust");
    level(KIND_FAST, 0);
    step(3);
    check(excursion_out == out_before, "dropped excursion delayed");
    stim.excursion_tgl = !stim.excursion_tgl;
    step(2);
    check(excursion_out != out_before, "excursion not passed after distrust");
  endtask

  // Random traffic from a random start state
  int unsigned seen_ref = 0;
  int unsigned seen_pri = 0;
  int unsigned seen_excluded = 0;
  int unsigned seen_admitted = 0;
  int unsigned seen_pending_decided = 0;

  int unsigned band_episodes = 0;
  bit band_level_q = 0;
  bit band_seen_pri = 0;
  bit band_seen_ref = 0;
  bit band_ref_late = 0;
  bit band_was_open = 0;
  int unsigned band_moves = 0;

  // Values around the noise floor of the band evidence in most evaluations, so that a band
  // episode often waits for the next one, and around the OFF thresholds in the rest
  function automatic int rand_value(int unsigned off, bit calm);
    int span;
    span = calm ? 16 : int'(off) * 3 + 1;
    return int'($urandom_range(0, 2 * span)) - span;
  endfunction

  // Every band episode raises fault 6 or its fault-26 bit, and both only when the reference
  // blame came first and moved, counted from the outputs alone. The episode is open while its
  // level is high and in the cycle of a fall while pending, the cycle after which the pending
  // bit clears.
  task automatic watch_band_episode(bit level_before, bit pending_before);
    bit open_now;
    open_now = level_before || pending_before;
    if (open_now) begin
      band_ref_late |= band_seen_pri && stat_if.net_status[12+KIND_BAND];
      band_seen_pri |= fault_band;
      band_seen_ref |= stat_if.net_status[12+KIND_BAND];
    end
    band_was_open = open_now;
  endtask

  task automatic random_start();
    net_state_e states[4] = '{NET_OFF, NET_QUALIFY, NET_ADMITTED, NET_EXCLUDED};
    reset_dut();
    cfg.det_slow_win = 5'($urandom_range(10, 12));
    cfg.net_enable = 1'($urandom_range(0, 3) != 0);
    stim.det[KIND_FAST] = 1'($urandom_range(0, 1));
    stim.det[KIND_SLOW] = 1'($urandom_range(0, 1));
    stim.band = 1'($urandom_range(0, 1));
    step($urandom_range(0, 3));
    reload(states[$urandom_range(0, 3)]);
    band_seen_pri = 0;
    band_seen_ref = 0;
    band_ref_late = 0;
    band_was_open = 0;
    band_level_q  = stim.band;
  endtask

  task automatic test_random(int unsigned cycles);
    random_start();
    for (int unsigned n = 0; n < cycles; n++) begin
      int unsigned pick;
      bit calm;
      pick = $urandom_range(0, 999);
      for (int k = 0; k < NET_KINDS; k++) begin
        if ($urandom_range(0, 39) == 0) stim.det[k] = !stim.det[k];
      end
      if ($urandom_range(0, 39) == 0) stim.band = !stim.band;
      if ($urandom_range(0, 29) == 0) stim.excursion_tgl = !stim.excursion_tgl;
      if ($urandom_range(0, 7) == 0) begin
        stim.eval = 1;
        stim.slot_counted = $urandom_range(0, 9) != 0;
        stim.sample_missing = $urandom_range(0, 29) == 0;
        calm = $urandom_range(0, 2) == 0;
        for (int k = 0; k < NET_KINDS; k++) begin
          stim.nr[k] = rand_value(stim.off[k], calm);
          stim.pn[k] = rand_value(stim.off[k], calm);
          stim.nr_over_on[k] = $urandom_range(0, 15) == 0;
          stim.pn_over_on[k] = $urandom_range(0, 15) == 0;
          stim.nr_conf[k] = $urandom_range(0, 39) == 0;
          stim.pn_conf[k] = $urandom_range(0, 3) == 0;
        end
      end
      // network events are rare and short, so admission is reached often
      if (!stim.net_valid) stim.net_valid = $urandom_range(0, 19) == 0;
      else if (pick < 3) stim.net_valid = 0;
      if (stim.lost) stim.lost = $urandom_range(0, 19) != 0;
      else if (pick >= 3 && pick < 5) stim.lost = 1;
      if (stim.in_reset) stim.in_reset = $urandom_range(0, 19) != 0;
      else if (pick == 5) stim.in_reset = 1;
      if (pick >= 6 && pick < 9) begin
        cfg_t next;
        next = cfg;
        next.net_enable = $urandom_range(0, 4) != 0;
        next.net_rearm = $urandom_range(0, 2) == 0;
        next.det_slow_win = 5'($urandom_range(9, 12));
        next.net_fast_off = 16'($urandom_range(50, 300));
        next.net_slow_off = 16'($urandom_range(50, 300));
        next.net_phase_off = 16'($urandom_range(100, 600));
        cfg = next;
        stim.load = 1;
      end else if (pick == 9) begin
        stim.kept = net_state_e'($urandom_range(0, 3));
        stim.set_reload = 1;
      end else if (pick == 10 && $urandom_range(0, 19) == 0) begin
        random_start();
      end
      begin
        bit level_now;
        bit pending_now;
        bit open_before;
        open_before = band_was_open;
        drive();
        #1;
        level_now   = stim.band;
        pending_now = stat_if.net_status[6];
        // an episode ends when the previous cycle was open and this one starts afresh or closes
        if (open_before && (!(level_now || pending_now) || (level_now && !band_level_q))) begin
          band_episodes++;
          band_moves += band_seen_pri && band_seen_ref;
          check((band_seen_pri || band_seen_ref) && !band_ref_late, $sformatf(
                "band episode %0d raised fault 6 %0d and fault 26 %0d, fault 26 after fault 6 %0d",
                band_episodes,
                band_seen_pri,
                band_seen_ref,
                band_ref_late
                ));
          band_seen_pri = 0;
          band_seen_ref = 0;
          band_ref_late = 0;
        end
        watch_band_episode(level_now, pending_now);
        band_level_q = level_now;
      end
      step();
      if (ref_outlier) seen_ref++;
      if (|{fault_fast, fault_slow, fault_phase, fault_band}) seen_pri++;
      if (net_state == NET_EXCLUDED) seen_excluded++;
      if (net_state == NET_ADMITTED) seen_admitted++;
      if (stat_if.net_status[6]) seen_pending_decided++;
    end
    $display(
        "random: %0d cycles with a reference blame, %0d with a primary blame, %0d admitted, %0d excluded, %0d band pending",
        seen_ref, seen_pri, seen_admitted, seen_excluded, seen_pending_decided);
    $display("random: %0d band episodes checked for their faults, %0d with a moved blame",
             band_episodes, band_moves);
    check(
        seen_ref > 100 && seen_pri > 100 && seen_admitted > 1000 && seen_excluded > 100 &&
          seen_pending_decided > 50 && band_episodes > 500 && band_moves > 10,
        "random traffic did not reach every state");
  endtask

  initial begin
    void'(reseed_process("tb_vote"));
    if (!$value$plusargs("test=%s", test)) test = "det_blame";
    model = new();
    cfg   = cfg_reset();
    clear_stim();
    reset_dut();
    step(2);
    case (test)
      "det_blame": test_det_blame();
      "band": test_band();
      "blame_held": test_blame_held();
      "blame_move": test_blame_move();
      "admission": test_admission();
      "net_events": test_net_events();
      "exclusion": test_exclusion();
      "load_cycle": test_load_cycle();
      "reload": test_reload();
      "counts": test_counts();
      "excursion": test_excursion();
      "random": test_random(200_000);
      default: begin
        $display("TEST FAILED: unknown test %s", test);
        $fatal(1);
      end
    endcase
    step(4);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED: %s", test);
    else $display("TEST FAILED: %s, %0d errors", test, errors);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $fatal(1);
    end
  end

endmodule

// Both timers through the tick bridge: a step or slew must reach both at the same tick, the
// primary resumes on the true time after a clk_sys reset, and a load next to an apply tick
// takes the operation exactly once
module tb_timers_align;
  import wtb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam longint unsigned WATCHDOG_CYCLES = 2000000;
  // Offsets between the primary at the observation of tick j and secondary(j) may move
  // by the observation jitter of one clk_sys cycle and the slew rounding of both timers.
  localparam longint OFFSET_BOUND = longint'(8) << 32;
  localparam real SYS_PERIOD_NS = 2.778;
  localparam real REF_PERIOD_NS = 20.0;
  localparam int unsigned SYS_RESETS = 24;
  localparam int unsigned RESET_CYCLES = 40;
  localparam int unsigned TOGGLE_SWEEP = 64;
  // Two observations of ticks lie less than a clk_sys cycle apart in their delay from the
  // edge, and the slews of the two timers differ by less than a secondary slew step.
  localparam real LOAD_BOUND_NS = SYS_PERIOD_NS + 0.1;

  typedef logic signed [95:0] swide_t;

  logic         clk_sys;
  logic         clk_ref;
  logic         rst_sys_n;
  logic         rst_ref_n;
  op_t          op;
  logic         op_tgl;
  tick_bundle_t bundle_next;
  tick_num_t    tick_num_next;
  time_t        pri_time;
  logic         pri_valid;
  logic         slew_busy;
  logic         slew_done;
  logic         reload_done;
  logic         reload_req;
  logic         op_apply;

  wtb_cfg_if sys_cfg ();
  wtb_cfg_if ref_cfg ();
  wtb_tick_if ticks ();
  wtb_snap_if snaps ();
  wtb_ref_stat_if stat ();

  initial begin
    clk_sys = 1'b0;
    forever #(SYS_PERIOD_NS / 2.0) clk_sys = !clk_sys;
  end

  initial begin
    clk_ref = 1'b0;
    #0.7;
    forever #(REF_PERIOD_NS / 2.0) clk_ref = !clk_ref;
  end

  wtb_secondary_timer u_secondary (
      .clk            (clk_ref),
      .rst_n          (rst_ref_n),
      .cfg            (ref_cfg.dst),
      .trim           ('0),
      .op             (op),
      .op_tgl         (op_tgl),
      .snap_in        (snaps.sink),
      .reseed_req     (1'b0),
      .follow_req     (1'b0),
      .base_corr      ('0),
      .base_corr_valid(1'b0),
      .tick_count     (),
      .slot_next      (),
      .snap_tick_next (),
      .tick_num_next  (tick_num_next),
      .sec_time       (),
      .sec_valid      (),
      .bundle_next    (bundle_next),
      .op_busy        (),
      .stat           (stat.sec)
  );

  wtb_tick_bridge u_bridge (
      .clk_ref      (clk_ref),
      .rst_ref_n    (rst_ref_n),
      .clk_sys      (clk_sys),
      .rst_sys_n    (rst_sys_n),
      .rst_sys_pin_n(rst_sys_n),
      .rst_ref_pin_n(rst_ref_n),
      .bundle_next  (bundle_next),
      .tick_num_next(tick_num_next),
      .sys_lost     (1'b0),
      .tick_out     (ticks.bridge)
  );

  wtb_primary_timer u_primary (
      .clk_sys    (clk_sys),
      .rst_n      (rst_sys_n),
      .ticks      (ticks.sink),
      .cfg        (sys_cfg.dst),
      .op         (op),
      .op_apply   (op_apply),
      .reload_req (reload_req),
      .time_out   (pri_time),
      .time_valid (pri_valid),
      .slew_busy  (slew_busy),
      .slew_done  (slew_done),
      .reload_done(reload_done)
  );

  // The register unit's completion: the first observed tick whose op_ack equals the toggle sent.
  // The reset sweep of load_ops flips the toggle inside the clk_sys reset, which the register
  // unit cannot do, so this stand-in keeps its operation over the reset, as if it had been
  // accepted just before it and clk_ref had not seen the reset.
  logic op_sent;

  assign op_apply = ticks.tick && op_sent && (ticks.bundle.op_ack == op_tgl);

  always @(posedge clk_sys) begin
    if (op_apply) op_sent <= 1'b0;
  end

  // Offset of the primary at the observation of tick j against secondary(j)
  longint unsigned checks;
  longint unsigned errors;
  longint unsigned observed;
  longint unsigned cycle;
  bit              have_reference;
  swide_t          reference;
  swide_t          offset;

  always @(posedge clk_sys) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog");
    end
    if (rst_sys_n && ticks.tick && ticks.bundle.valid && pri_valid) begin
      offset = swide_t'(pri_time - ticks.bundle.sec_time);
      observed++;
      if (!have_reference && observed > 4) begin
        have_reference = 1'b1;
        reference = offset;
      end else if (have_reference) begin
        swide_t distance;
        distance = offset - reference;
        checks++;
        if (distance > swide_t'(OFFSET_BOUND) || distance < -swide_t'(OFFSET_BOUND)) begin
          errors++;
          if (errors < 10) begin
            $display("TEST FAILED: tick %0d offset moved by %0d LSB", ticks.tick_num, distance);
          end
        end
      end
    end
  end

  // True time. Every clk_ref edge writes secondary(k) for the time of that edge, and the
  // secondary counts exactly 20 ns per tick, so the true time at t is the last secondary
  // time plus the time since its edge.
  realtime last_edge_time;
  time_t   last_edge_sec;
  realtime prev_edge_time;
  time_t   prev_edge_sec;

  always @(posedge clk_ref) begin
    if (rst_ref_n) begin
      prev_edge_time = last_edge_time;
      prev_edge_sec  = last_edge_sec;
      last_edge_time = $realtime;
      last_edge_sec  = bundle_next.sec_time;
    end
  end

  // Error of the primary against the true time at the start of each clk_sys cycle. A tick
  // edge is seen 2 to 3 cycles later at the start of the cycle that observes it, and the
  // load adds lat in its place, so a load leaves the primary lat - 3 to lat - 2 cycles off.
  bit              reset_check;
  real             lat_ns;
  real             error_low;
  real             error_high;
  real             error_min;
  real             error_max;
  longint unsigned true_checks;
  longint unsigned true_errors;
  longint unsigned landings;
  logic            pri_valid_q;

  always @(posedge clk_sys) begin
    if (reset_check && rst_sys_n && pri_valid) begin
      realtime cycle_start;
      realtime edge_time;
      time_t   edge_sec;
      real     error_ns;
      cycle_start = $realtime - SYS_PERIOD_NS;
      edge_time   = last_edge_time;
      edge_sec    = last_edge_sec;
      if (edge_time > cycle_start) begin
        edge_time = prev_edge_time;
        edge_sec  = prev_edge_sec;
      end
      error_ns = real'(longint'(swide_t'(pri_time - edge_sec) >>> 16)) / 65536.0 -
          (cycle_start - edge_time);
      true_checks++;
      if (error_ns < error_min) error_min = error_ns;
      if (error_ns > error_max) error_max = error_ns;
      if (error_ns < error_low || error_ns > error_high) begin
        true_errors++;
        if (true_errors < 10) begin
          $display("TEST FAILED: primary %.3f ns off the true time at %.3f ns", error_ns, $realtime);
        end
      end
    end
    if (!rst_sys_n) begin
      pri_valid_q = 1'b0;
    end else begin
      if (reset_check && pri_valid && !pri_valid_q) landings++;
      pri_valid_q = pri_valid;
    end
  end

  // Reload next to the apply tick A: reload_shift -1 takes the tick before A, whose
  // observation falls while the secondary's next bundle already carries op_apply, 0 takes
  // A and 1 the tick after it.
  bit        reload_armed;
  bit        reload_taken;
  int        reload_shift;
  bit        apply_seen;
  tick_num_t apply_tick;

  always_comb begin
    reload_req = 1'b0;
    if (reload_armed && !reload_taken && ticks.tick) begin
      if (reload_shift < 0) reload_req = bundle_next.op_apply && !ticks.bundle.op_apply;
      else if (reload_shift == 0) reload_req = ticks.bundle.op_apply;
      else reload_req = apply_seen && ticks.tick_num == tick_num_t'(apply_tick + 1'b1);
    end
  end

  // Apply tick as clk_ref writes it, which clk_sys may not observe
  tick_num_t ref_apply_tick;

  always @(posedge clk_ref) begin
    if (rst_ref_n && bundle_next.op_apply) ref_apply_tick <= tick_num_next;
  end

  // Loads, the observed apply tick, and the primary against secondary(k) + lat at every
  // observed tick k
  bit              load_check;
  longint unsigned sys_cycle;
  int              reloads;
  tick_num_t       reload_tick;
  int              observed_since_reset;
  int              apply_index;
  bit              first_load_pending;
  bit              first_load_seen;
  tick_num_t       first_load_tick;
  longint unsigned last_tick_cycle;
  tick_num_t       last_tick_num;
  logic            pri_valid_prev;
  longint unsigned load_checks;
  longint unsigned load_errors;
  real             load_worst_ns;

  always @(posedge clk_sys) begin
    sys_cycle++;
    if (!rst_sys_n) begin
      observed_since_reset = 0;
      apply_index          = 0;
      first_load_pending   = 1'b1;
      pri_valid_prev       = 1'b0;
    end else begin
      if (reload_req) begin
        reloads++;
        reload_tick = ticks.tick_num;
        reload_taken <= 1'b1;
      end
      if (pri_valid && !pri_valid_prev && first_load_pending) begin
        first_load_pending = 1'b0;
        first_load_seen    = 1'b1;
        first_load_tick    = last_tick_num;
        if (last_tick_cycle + 4 != sys_cycle) begin
          load_errors++;
          $display("TEST FAILED: primary valid %0d cycles after the last tick", sys_cycle - last_tick_cycle);
        end
      end
      pri_valid_prev = pri_valid;
      if (ticks.tick) begin
        observed_since_reset++;
        last_tick_cycle = sys_cycle;
        last_tick_num   = ticks.tick_num;
        if (ticks.bundle.op_apply) begin
          apply_index = observed_since_reset;
          apply_seen <= 1'b1;
          apply_tick <= ticks.tick_num;
        end
      end
      if (load_check && ticks.tick && ticks.bundle.valid && pri_valid) begin
        real error_ns;
        error_ns = real'(longint'(swide_t'(pri_time - ticks.bundle.sec_time -
            (time_t'(sys_cfg.active.xc_latency) << 16)) >>> 16)) / 65536.0;
        load_checks++;
        if (error_ns > load_worst_ns) load_worst_ns = error_ns;
        if (-error_ns > load_worst_ns) load_worst_ns = -error_ns;
        if (error_ns > LOAD_BOUND_NS || error_ns < -LOAD_BOUND_NS) begin
          load_errors++;
          if (load_errors < 10) begin
            $display("TEST FAILED: tick %0d primary %.3f ns off secondary plus lat", ticks.tick_num,
                     error_ns);
          end
        end
      end
    end
  end

  // Reloads at A - 1, A and A + 1 for steps and slews, then clk_sys resets with the toggle of
  // a step swept across them, so the first load after the reset falls next to A
  task automatic load_ops();
    int before_apply;
    int after_skip;
    int at_apply;
    load_check    = 1'b1;
    load_worst_ns = 0.0;
    for (int shift = -1; shift <= 1; shift++) begin
      for (int slew = 0; slew < 2; slew++) begin
        reload_shift = shift;
        reloads      = 0;
        apply_seen   <= 1'b0;
        reload_taken <= 1'b0;
        reload_armed = 1'b1;
        if (slew) operation(OP_SLEW, longint'($urandom_range(20, 40)) * (shift == 0 ? -1 : 1));
        else operation(OP_STEP, longint'($urandom_range(500, 1000000)));
        reload_armed = 1'b0;
        if (reloads != 1 || reload_tick != tick_num_t'(apply_tick + shift)) begin
          load_errors++;
          $display("TEST FAILED: %0d reloads, at tick %0d for the apply tick %0d and shift %0d",
                   reloads, reload_tick, apply_tick, shift);
        end
      end
    end
    before_apply = 0;
    after_skip   = 0;
    at_apply     = 0;
    // clk_ref does not see the clk_sys reset here, so a step toggled inside it still applies.
    // Only steps are swept, because a slew applied in the reset would run on the secondary alone.
    for (int at = 0; at < TOGGLE_SWEEP; at++) begin
      @(negedge clk_sys);
      op.kind          = OP_STEP;
      op.amount        = longint'($urandom_range(500, 1000000));
      first_load_seen  = 1'b0;
      rst_sys_n        = 1'b0;
      for (int n = 0; n < 2 * TOGGLE_SWEEP; n++) begin
        if (n == at) begin
          op_tgl  <= !op_tgl;
          op_sent <= 1'b1;
        end
        if (n == RESET_CYCLES) rst_sys_n = 1'b1;
        @(negedge clk_sys);
      end
      repeat (200) @(negedge clk_sys);
      if (!first_load_seen) begin
        load_errors++;
        $display("TEST FAILED: no load after the clk_sys reset");
      end else if (first_load_tick == tick_num_t'(ref_apply_tick - 1'b1)) begin
        before_apply++;
      end else if (first_load_tick == ref_apply_tick) begin
        at_apply++;
      end else if (apply_index == 2) begin
        after_skip++;
        if (first_load_tick != tick_num_t'(ref_apply_tick + 1'b1)) begin
          load_errors++;
          $display("TEST FAILED: first load at tick %0d after the skipped apply tick %0d",
                   first_load_tick, ref_apply_tick);
        end
      end
    end
    $display("load next to the apply tick: %0d checks, worst %.3f ns (bound %.3f ns)", load_checks,
             load_worst_ns, LOAD_BOUND_NS);
    $display("first load after a clk_sys reset: %0d at A - 1, %0d at A + 1 after skipping A, %0d at A",
             before_apply, after_skip, at_apply);
    if (load_errors == 0 && load_checks > 1000 && before_apply > 0 && after_skip > 0 &&
        at_apply == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", load_errors, load_checks);
    end
    $finish;
  endtask

  // clk_sys resets of about 100 ns at random tick phases, with clk_ref running on
  task automatic sys_resets();
    lat_ns = real'(sys_cfg.active.xc_latency) / 65536.0;
    error_low = lat_ns - 3.0 * SYS_PERIOD_NS - 0.01;
    error_high = lat_ns - 2.0 * SYS_PERIOD_NS + 0.01;
    error_min = 1.0e9;
    error_max = -1.0e9;
    true_checks = 0;
    true_errors = 0;
    landings = 0;
    pri_valid_q = 1'b0;
    reset_check = 1'b1;
    repeat (200) @(negedge clk_sys);
    for (int i = 0; i < SYS_RESETS; i++) begin
      #($urandom_range(0, 20000) * 1ps);
      @(negedge clk_sys);
      rst_sys_n = 1'b0;
      #($urandom_range(100000, 120000) * 1ps);
      @(negedge clk_sys);
      rst_sys_n = 1'b1;
      repeat (300) @(negedge clk_sys);
    end
    $display("sys reset: %0d loads, error %.3f to %.3f ns, allowed %.3f to %.3f ns", landings, error_min,
             error_max, error_low, error_high);
    if (true_errors == 0 && landings == SYS_RESETS + 1 && true_checks > 1000) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks, %0d loads", true_errors, true_checks, landings);
    end
    $finish;
  endtask

  // Operations as the register unit sends them: op held, toggle, op kept until applied
  task automatic operation(input op_kind_e kind, input longint amount);
    @(negedge clk_sys);
    op.kind   = kind;
    op.amount = amount;
    repeat (4) @(negedge clk_sys);
    // nonblocking, because a falling clk_sys edge can meet a rising clk_ref edge
    op_tgl  <= !op_tgl;
    op_sent <= 1'b1;
    @(posedge clk_sys iff (ticks.tick && ticks.bundle.op_apply));
    repeat (200) @(negedge clk_sys);
    while (slew_busy) @(negedge clk_sys);
    repeat (200) @(negedge clk_sys);
  endtask

  initial begin
    int unsigned seed;
    string scenario;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "align";
    process::self().srandom(seed);
    checks = 0;
    errors = 0;
    observed = 0;
    cycle = 0;
    have_reference = 1'b0;
    reset_check = 1'b0;
    load_check = 1'b0;
    load_checks = 0;
    load_errors = 0;
    reload_armed = 1'b0;
    reload_taken = 1'b0;
    reload_shift = 0;
    apply_seen = 1'b0;
    sys_cycle = 0;
    rst_sys_n = 1'b0;
    rst_ref_n = 1'b0;
    sys_cfg.active = cfg_reset();
    // PRI_INC of the bench's clk_sys period, so the true time needs no rate term
    sys_cfg.active.pri_inc = inc_t'(longint'(SYS_PERIOD_NS * 4294967296.0 + 0.5));
    sys_cfg.load = 1'b0;
    ref_cfg.active = cfg_reset();
    ref_cfg.load = 1'b0;
    op = '{kind: OP_NONE, amount: '0};
    op_tgl = 1'b0;
    op_sent = 1'b0;
    snaps.snap_valid = 1'b0;
    snaps.snap = '0;
    snaps.act_code = '0;
    snaps.ref_gap = 1'b0;
    snaps.sys_in_reset = 1'b0;
    snaps.sys_faults = '0;
    #100;
    rst_sys_n = 1'b1;
    rst_ref_n = 1'b1;
    // seed the secondary as a snapshot pair would
    repeat (20) @(negedge clk_ref);
    snaps.snap.tick = tick_num_next - 3;
    snaps.snap.src_time = {32'h0, 32'h0001_0000, 32'h0};
    snaps.snap_valid = 1'b1;
    @(negedge clk_ref);
    snaps.snap_valid = 1'b0;
    repeat (400) @(negedge clk_sys);
    if (scenario == "sys_reset") sys_resets();
    if (scenario == "load_ops") load_ops();
    for (int i = 0; i < 6; i++) begin
      operation(OP_STEP, longint'($urandom_range(1, 1000000)));
      operation(OP_SLEW, longint'($urandom_range(0, 40)) - 20);
    end
    operation(OP_STEP, 64'h0000_0100_0000_0000);
    repeat (500) @(negedge clk_sys);
    $display("align: %0d ticks compared", checks);
    if (errors == 0 && checks > 100) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule

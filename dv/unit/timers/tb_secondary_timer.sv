// Unit test of the secondary timer against a tick-by-tick model in plain 96-bit arithmetic
module tb_secondary_timer;
  timeunit 1ns; timeprecision 1ps;

  import wtb_pkg::*;

  localparam int unsigned HIST = 64;
  localparam int unsigned LEAD = 4;
  localparam longint unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned BASE_CORR_W = 48;

  typedef logic [95:0] wide_t;
  typedef logic signed [BASE_CORR_W-1:0] corr_t;

  // Clock, reset and the unit
  logic                          clk_ref;
  logic                          rst_n;
  trim_t                         trim;
  corr_t                         base_corr;
  logic                          base_corr_valid;
  op_t                           op;
  logic                          op_tgl;
  logic                          reseed_req;
  logic                          follow_req;
  logic         [RAW_TICK_W-1:0] tick_count;
  logic                          slot_next;
  logic                          snap_tick_next;
  tick_num_t                     tick_num_next;
  time_t                         sec_time;
  logic                          sec_valid;
  time_t                         next_sec_time;
  time_t                         next_sec_next;
  logic                          next_valid;
  logic                          next_slot;
  logic                          next_op_apply;
  logic                          next_op_ack;
  logic                          op_busy;
  tick_bundle_t                  bundle_next;

  wtb_cfg_if cfg ();
  wtb_snap_if snaps ();
  wtb_ref_stat_if stat ();

  assign next_sec_time = bundle_next.sec_time;
  assign next_sec_next = bundle_next.sec_next;
  assign next_valid    = bundle_next.valid;
  assign next_slot     = bundle_next.slot;
  assign next_op_apply = bundle_next.op_apply;
  assign next_op_ack   = bundle_next.op_ack;

  initial begin
    clk_ref = 1'b0;
    forever #10 clk_ref = !clk_ref;
  end

  wtb_secondary_timer u_dut (
      .clk            (clk_ref),
      .rst_n          (rst_n),
      .cfg            (cfg.dst),
      .trim           (trim),
      .base_corr      (base_corr),
      .base_corr_valid(base_corr_valid),
      .op             (op),
      .op_tgl         (op_tgl),
      .snap_in        (snaps.sink),
      .reseed_req     (reseed_req),
      .follow_req     (follow_req),
      .tick_count     (tick_count),
      .slot_next      (slot_next),
      .snap_tick_next (snap_tick_next),
      .tick_num_next  (tick_num_next),
      .sec_time       (sec_time),
      .sec_valid      (sec_valid),
      .bundle_next    (bundle_next),
      .op_busy        (op_busy),
      .stat           (stat.sec)
  );

  // Check bookkeeping
  longint unsigned model_k;
  longint unsigned checks;
  longint unsigned errors;
  longint unsigned value_checks;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("TEST FAILED: tick %0d %s", model_k, what);
    end
  endtask

  // Model
  //
  // secondary(m) = secondary(m-1) + inc(m-4) + term(m), where inc(x) is SEC_INC + trim in
  // the cycle with tick count x and term(m) is the operation share of tick m. A request
  // seen in cycle c (two cycles after the toggle) sets op_apply in cycle c+1, a step is
  // the term of tick c+3, and a slew gives min(remainder, s(m-4)) to each tick from c+3
  // on. A base correction in cycle c is added to tick c+3 as well, but only if
  // secondary(c+2) is valid then. A pair that arrives in cycle c for tick j seeds
  // secondary(c+3) = src - lat + (c+3-j) * inc(c).
  //
  // A reseed request makes a reseed due. It takes the first pair, from the request's own on,
  // whose source is valid and not stale, and until then the secondary runs on with valid
  // bundles but with sec_valid low. An unseeded secondary seeds from any pair.
  //
  // A follow pair in cycle c rebases the same way from tick c+4 on and keeps valid and a
  // running slew, while secondary(c+3) still comes from the old base. It is skipped for a
  // source that is invalid, stale or below the latency, and while a reseed is due.
  //
  // A step or a correction taken in cycle c lands on tick c+3. A seed, a reseed and a follow
  // take a pair for tick j (the count less the pair's age) only if j is at least the landing
  // tick of the newest one plus 3. One taken in the cycle of the pair does not count.
  //
  // The bundle's op_ack is the toggle seen (tgl_seen), so it moves in the bundle that carries
  // op_apply, or in the one after a dropped request. A request of kind OP_NONE, and every
  // request seen while clk_ref sees a clk_sys reset, is dropped, and the reset ends a slew.
  wide_t           inc_vis             [HIST];
  wide_t           step_vis            [HIST];
  wide_t           value               [HIST];
  bit              valid               [HIST];
  wide_t           plain_delta         [HIST];
  wide_t           corr_at             [HIST];
  bit              corr_flag           [HIST];
  bit              model_seeded;
  bit              model_due;
  longint unsigned due_cycles;
  longint unsigned reseeds;
  longint unsigned reseeds_waited;
  longint unsigned stale_seeds;
  longint unsigned due_bundle_valid;
  int unsigned     stale_one_in;
  bit              tgl_meta;
  bit              tgl_sync;
  bit              tgl_seen;
  bit              slew_on;
  bit              slew_neg;
  wide_t           slew_rem;
  bit              apply_next;
  longint unsigned acks_with_apply;
  longint unsigned acks_dropped;
  longint unsigned drops_in_reset;
  longint unsigned reset_cancels;
  longint unsigned seeds;
  longint unsigned steps;
  longint unsigned slews;
  longint unsigned applies;
  longint unsigned corrections;
  longint unsigned corr_dropped;
  longint unsigned corr_with_step;
  longint unsigned corr_with_slew;
  longint unsigned corr_checks;
  bit              rebased_pending;
  wide_t           rebased;
  bit              landed_seen;
  bit              landed_by_corr;
  longint          landed_tick;
  longint unsigned seed_skips;
  longint unsigned reseed_skips;
  longint unsigned reseed_skips_corr;
  longint unsigned follow_skips_corr;
  longint unsigned taken_at_3;
  longint unsigned skipped_at_2;
  longint unsigned follows;
  longint unsigned follows_in_slew;
  longint unsigned follow_skips_step;
  longint unsigned follow_skips_source;

  function automatic int unsigned slot(longint unsigned at);
    return int'(at % HIST);
  endfunction

  always @(posedge clk_ref) begin
    if (!rst_n) begin
      model_k         = 0;
      model_seeded    = 1'b0;
      model_due       = 1'b0;
      tgl_meta        = 1'b0;
      tgl_sync        = 1'b0;
      tgl_seen        = 1'b0;
      slew_on         = 1'b0;
      apply_next      = 1'b0;
      rebased_pending = 1'b0;
      landed_seen     = 1'b0;
      for (int i = 0; i < HIST; i++) begin
        valid[i]     = 1'b0;
        inc_vis[i]   = '0;
        step_vis[i]  = '0;
        corr_flag[i] = 1'b0;
      end
    end else begin
      automatic longint unsigned k = model_k;
      automatic longint unsigned m = k + LEAD - 1;
      automatic wide_t inc_now = wide_t'(inc_t'(cfg.active.sec_inc + inc_t'(trim)));
      automatic wide_t lat = wide_t'(cfg.active.xc_latency) << 16;
      automatic bit seeded_before = model_seeded;
      automatic bit request;
      automatic bit take;
      automatic bit seed;
      automatic bit due = reseed_req || model_due;
      automatic bit fresh = snaps.snap.src_valid && !snaps.snap.src_stale;
      automatic bit reseed_now;
      automatic bit follow_take = 1'b0;
      automatic bit slew_cancel;
      automatic wide_t term = '0;
      automatic bit term_neg = 1'b0;
      automatic bit corr = base_corr_valid && valid[slot(k+2)];
      automatic wide_t corr_amount = '0;
      automatic tick_num_t pair_age = tick_num_t'(k) - snaps.snap.tick;
      automatic longint pair_tick = longint'(k) - longint'(pair_age);
      automatic bit clear = !landed_seen || pair_tick >= landed_tick + 3;
      automatic bit seed_wanted = snaps.snap_valid && (!model_seeded || (due && fresh));
      automatic bit follow_wanted;

      // counter and tick flags
      check(tick_count == k, $sformatf("tick_count %0d", tick_count));
      check(slot_next == ((k + 1) % 1024 == 0), "slot_next");
      check(next_slot == slot_next, "next_slot");
      check(snap_tick_next == ((k + 1) % 16 == 0), "snap_tick_next");
      check(tick_num_next == tick_num_t'(k + 1), "tick_num_next");

      // values presented in this cycle
      check(sec_valid == (valid[slot(k)] && !model_due), $sformatf("sec_valid %0b", sec_valid));
      check(next_valid == (valid[slot(k+1)] && valid[slot(k+2)]), $sformatf(
            "next_valid %0b", next_valid));
      if (sec_valid && valid[slot(k)]) begin
        check(sec_time == value[slot(k)], $sformatf(
              "sec_time %h expected %h", sec_time, value[slot(k)]));
        value_checks++;
      end
      if (next_valid && valid[slot(k+1)] && valid[slot(k+2)]) begin
        check(next_sec_time == value[slot(k+1)], $sformatf(
              "next_sec_time %h expected %h", next_sec_time, value[slot(k+1)]));
        check(next_sec_next == value[slot(k+2)], $sformatf(
              "next_sec_next %h expected %h", next_sec_next, value[slot(k+2)]));
        value_checks++;
        // first corrected value: sec_time has no share of it, sec_next all of it
        if (corr_flag[slot(k+2)]) begin
          automatic wide_t seen = next_sec_next - next_sec_time;
          automatic wide_t expected = plain_delta[slot(k+2)] + corr_at[slot(k+2)];
          check(seen == expected, $sformatf("corrected step %h expected %h", seen, expected));
          corr_checks++;
        end
      end
      check(next_op_apply == apply_next, $sformatf("next_op_apply %0b", next_op_apply));
      check(next_op_ack == tgl_seen, $sformatf("next_op_ack %0b expected %0b", next_op_ack,
                                               tgl_seen));
      check(stat.sec_time == sec_time, "stat.sec_time");
      check(
          bundle_next.cfg_load == 1'b0 && bundle_next.sys_reload == 1'b0 &&
            bundle_next.failover_req == 1'b0,
          "bundle fields of other units");
      check(op_busy == (apply_next || slew_on), $sformatf("op_busy %0b", op_busy));

      // inputs of this cycle
      if (corr) corr_amount = {{(96 - BASE_CORR_W) {base_corr[BASE_CORR_W-1]}}, base_corr};
      inc_vis[slot(k)] = inc_now;
      step_vis[slot(k)] = (wide_t'(cfg.active.sec_inc) * wide_t'(cfg.active.slew_rate)) >> 20;
      request = tgl_sync != tgl_seen;
      take = request && op.kind != OP_NONE && !snaps.sys_in_reset;
      if (request && op.kind != OP_NONE && snaps.sys_in_reset) drops_in_reset++;
      if (take) acks_with_apply++;
      if (request && !take) acks_dropped++;
      seed = seed_wanted && clear;
      if (seed_wanted && !clear) begin
        if (!seeded_before) seed_skips++;
        else reseed_skips++;
        if (seeded_before && landed_by_corr) reseed_skips_corr++;
      end
      reseed_now = seed && seeded_before;
      if (model_due) due_cycles++;
      if (model_due && next_valid) due_bundle_valid++;
      if (reseed_now) reseeds++;
      if (reseed_now && !reseed_req) reseeds_waited++;
      if (seed && !seeded_before && snaps.snap.src_stale) stale_seeds++;
      follow_wanted = snaps.snap_valid && follow_req && model_seeded && !due && fresh &&
          wide_t'(snaps.snap.src_time) >= lat;
      if (snaps.snap_valid && follow_req && model_seeded && !due) begin
        if (!follow_wanted) begin
          follow_skips_source++;
        end else if (!clear) begin
          follow_skips_step++;
          if (landed_by_corr) follow_skips_corr++;
        end else begin
          follow_take = 1'b1;
          follows++;
        end
      end
      if (landed_seen && (seed_wanted || follow_wanted)) begin
        if (pair_tick == landed_tick + 3 && (seed || follow_take)) taken_at_3++;
        if (pair_tick == landed_tick + 2 && !seed && !follow_take) skipped_at_2++;
      end
      slew_cancel = reseed_req || seed || snaps.sys_in_reset;
      if (snaps.sys_in_reset && slew_on) reset_cancels++;
      apply_next  = take;
      if (take) applies++;
      if (base_corr_valid && !corr) corr_dropped++;
      if (corr) begin
        corrections++;
        if (take && op.kind == OP_STEP) corr_with_step++;
      end

      // operation term of tick m = k + 3
      if (take && op.kind == OP_STEP && op.amount >= 0) begin
        term = wide_t'(op.amount) << 32;
        steps++;
        landed_seen    = 1'b1;
        landed_by_corr = 1'b0;
        landed_tick    = k + 3;
      end
      if (corr) begin
        landed_seen    = 1'b1;
        landed_by_corr = 1'b1;
        landed_tick    = k + 3;
      end
      if (take && op.kind == OP_SLEW) begin
        slew_on  = 1'b1;
        slew_neg = op.amount < 0;
        slew_rem = wide_t'(op.amount < 0 ? -op.amount : op.amount) << 32;
        slews++;
      end else if (slew_cancel) begin
        slew_on = 1'b0;
      end
      if (slew_on) begin
        // the slew step of tick m is the one registered from cycle m - 4 = k - 1
        automatic wide_t s = step_vis[slot(k+HIST-1)];
        automatic wide_t share = (slew_rem <= s) ? slew_rem : s;
        term = share;
        term_neg = slew_neg;
        slew_rem = slew_rem - share;
        if (slew_rem == 0) slew_on = 1'b0;
        if (corr) corr_with_slew++;
        if (follow_take) follows_in_slew++;
      end

      // value of tick m
      if (seed) begin
        automatic tick_num_t age = tick_num_t'(k) - snaps.snap.tick;
        automatic bit from_zero = !snaps.snap.src_valid || wide_t'(snaps.snap.src_time) < lat;
        automatic wide_t seed_base = from_zero ? wide_t'(0) : wide_t'(snaps.snap.src_time) - lat;
        value[slot(m)] = seed_base + wide_t'(age + 3) * inc_now;
        model_seeded   = 1'b1;
        seeds++;
      end else begin
        value[slot(m)] = (rebased_pending ? rebased : value[slot(m-1)]) + inc_vis[slot(k+HIST-1)];
      end
      rebased_pending = 1'b0;
      value[slot(m)] = term_neg ? value[slot(m)] - term : value[slot(m)] + term;
      plain_delta[slot(m)] = value[slot(m)] - value[slot(m-1)];
      value[slot(m)] = value[slot(m)] + corr_amount;
      if (follow_take) begin
        automatic tick_num_t age = tick_num_t'(k) - snaps.snap.tick;
        rebased = wide_t'(snaps.snap.src_time) - lat + wide_t'(age + 3) * inc_now;
        rebased = term_neg ? rebased - term : rebased + term;
        rebased = rebased + corr_amount;
        rebased_pending = 1'b1;
      end
      corr_at[slot(m)] = corr_amount;
      corr_flag[slot(m)] = corr;
      valid[slot(m)] = seeded_before && !reseed_now;
      if (reseed_now) begin
        valid[slot(m-1)] = 1'b0;
        valid[slot(m-2)] = 1'b0;
        valid[slot(k+1)] = 1'b0;
      end
      model_due = due && !seed;

      // toggle synchronizer
      tgl_seen = tgl_sync;
      tgl_sync = tgl_meta;
      tgl_meta = op_tgl;
      model_k++;
    end
  end

  // Watchdog
  longint unsigned cycle;

  // Valid must stay up through every follow
  bit              watch_valid;
  longint unsigned valid_drops;

  always @(posedge clk_ref) begin
    if (watch_valid && !sec_valid) valid_drops++;
  end

  always @(posedge clk_ref) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog");
    end
  end

  // Stimulus
  cfg_t        cfg_now;
  int unsigned seed;
  string       scenario;

  function automatic wide_t rand96();
    return {$urandom(), $urandom(), $urandom()};
  endfunction

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk_ref);
  endtask

  task automatic load(input cfg_t load_cfg);
    @(negedge clk_ref);
    cfg_now    = load_cfg;
    cfg.active = load_cfg;
    cfg.load   = 1'b1;
    @(negedge clk_ref);
    cfg.load = 1'b0;
  endtask

  // A pair for a tick age ticks back from the current count
  task automatic pair(input int unsigned age, input wide_t src);
    @(negedge clk_ref);
    snaps.snap_valid     = 1'b1;
    snaps.snap.tick      = tick_num_t'(tick_count) - tick_num_t'(age);
    snaps.snap.src_time  = src;
    // one pair in eight has no valid source, one in eight a source below the latency
    snaps.snap.src_valid = ($urandom % 8) != 0;
    if (($urandom % 8) == 0) snaps.snap.src_time = time_t'($urandom % 4) << 32;
    snaps.snap.src_stale = (stale_one_in != 0) && (($urandom % stale_one_in) == 0);
    @(negedge clk_ref);
    snaps.snap_valid = 1'b0;
  endtask

  // A pair with all source flags given, and with a reseed request if ref_lost is set
  task automatic flagged_pair(input int unsigned age, input wide_t src, input bit src_valid,
                              input bit src_stale, input bit ref_lost);
    @(negedge clk_ref);
    snaps.snap_valid     = 1'b1;
    snaps.snap.tick      = tick_num_t'(tick_count) - tick_num_t'(age);
    snaps.snap.src_time  = src;
    snaps.snap.src_valid = src_valid;
    snaps.snap.src_stale = src_stale;
    reseed_req           = ref_lost;
    @(negedge clk_ref);
    snaps.snap_valid = 1'b0;
    reseed_req       = 1'b0;
  endtask

  // A pair with a follow request, from a negedge
  task automatic pulse_follow(input int unsigned age, input wide_t src, input bit src_valid,
                              input bit src_stale = 1'b0);
    snaps.snap_valid     = 1'b1;
    snaps.snap.tick      = tick_num_t'(tick_count) - tick_num_t'(age);
    snaps.snap.src_time  = src;
    snaps.snap.src_valid = src_valid;
    snaps.snap.src_stale = src_stale;
    follow_req           = 1'b1;
    @(negedge clk_ref);
    snaps.snap_valid = 1'b0;
    follow_req       = 1'b0;
  endtask

  // Output time of the tick age ticks back: the model's secondary of that tick plus the
  // latency and a deviation in units of 2^-32 ns
  task automatic follow_pair(input int unsigned age, input longint deviation);
    wide_t src;
    @(negedge clk_ref);
    src = value[slot(tick_count-age)] + (wide_t'(cfg.active.xc_latency) << 16) +
        {{32{deviation[63]}}, deviation};
    pulse_follow(age, src, 1'b1);
  endtask

  // Crystal deviation over one pair interval, up to 1.6 ns either way
  function automatic longint pair_deviation();
    return (longint'($urandom_range(0, 3200)) - 1600) * (64'sd1 <<< 32) / 1000;
  endfunction

  task automatic ref_reset();
    @(negedge clk_ref);
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(20);
  endtask

  task automatic reseed();
    @(negedge clk_ref);
    reseed_req = 1'b1;
    @(negedge clk_ref);
    reseed_req = 1'b0;
  endtask

  task automatic operation(input op_kind_e kind, input longint amount);
    @(negedge clk_ref);
    op.kind   = kind;
    op.amount = amount;
    wait_cycles(2);
    op_tgl = !op_tgl;
    wait_cycles(6);
  endtask

  // Base correction in the cycle sampled by the next edge, from a negedge. The amount
  // is random while not valid.
  task automatic pulse_correction(input corr_t amount);
    base_corr       = amount;
    base_corr_valid = 1'b1;
    @(negedge clk_ref);
    base_corr_valid = 1'b0;
    base_corr       = corr_t'({$urandom(), $urandom()});
  endtask

  task automatic correction(input corr_t amount);
    @(negedge clk_ref);
    pulse_correction(amount);
  endtask

  task automatic correction_at_count(input logic [SLOT_TICKS_LOG2-1:0] low, input corr_t amount);
    @(negedge clk_ref);
    while (tick_count[SLOT_TICKS_LOG2-1:0] != low) @(negedge clk_ref);
    pulse_correction(amount);
  endtask

  // An operation and a correction lag cycles after the cycle that sees the request
  // (lag >= -2)
  task automatic operation_corrected(input op_kind_e kind, input longint amount, input int lag,
                                     input corr_t corr_amount);
    @(negedge clk_ref);
    op.kind   = kind;
    op.amount = amount;
    wait_cycles(2);
    op_tgl = !op_tgl;
    wait_cycles(2 + lag);
    pulse_correction(corr_amount);
    wait_cycles(6);
  endtask

  // Mostly a few ns, sometimes anything the servo can send
  function automatic corr_t random_correction();
    if (($urandom % 4) == 0) return corr_t'({$urandom(), $urandom()}) & ~corr_t'(16'hFFFF);
    return corr_t'(longint'($urandom_range(0, 2 ** 14)) - 2 ** 13) <<< 26;
  endfunction

  task automatic wait_ops();
    int unsigned guard;
    guard = 0;
    while (op_busy && guard < 100000) begin
      wait_cycles(1);
      guard++;
    end
    wait_cycles(3);
  endtask

  task automatic scenario_basic();
    cfg_t c;
    pair(2, rand96());
    wait_cycles(1500);
    // trim changes between and at slot boundaries, and nominal loads
    for (int i = 0; i < 40; i++) begin
      wait_cycles($urandom_range(1, 200));
      trim = $urandom();
      if (i % 5 == 0) begin
        c = cfg_now;
        c.sec_inc = {8'($urandom_range(1, 255)), $urandom()};
        c.xc_latency = $urandom();
        load(c);
      end
    end
    // trim changes in back-to-back cycles
    for (int i = 0; i < 20; i++) begin
      @(negedge clk_ref);
      trim = $urandom();
    end
    wait_cycles(1100);
  endtask

  task automatic scenario_ops();
    cfg_t c;
    pair(1, rand96());
    wait_cycles(20);
    operation(OP_STEP, 0);
    operation(OP_STEP, 5);
    operation(OP_STEP, 64'h7FFF_FFFF_FFFF_FFFF);
    operation(OP_STEP, -3);
    operation(OP_NONE, 10);
    // step of 2^22 per tick: whole remainders
    c = cfg_now;
    c.sec_inc = 40'h01_0000_0000;
    c.slew_rate = 11'd1024;
    load(c);
    wait_cycles(5);
    operation(OP_SLEW, 0);
    wait_ops();
    operation(OP_SLEW, 1);
    wait_ops();
    operation(OP_SLEW, -2);
    wait_ops();
    // maximum rate at 20 ns, and a load that changes the step during the slew
    c = cfg_now;
    c.sec_inc = SEC_INC_RESET;
    c.slew_rate = SLEW_RATE_MAX;
    load(c);
    wait_cycles(5);
    operation(OP_SLEW, 3);
    wait_cycles(40);
    c.slew_rate = 11'd3;
    load(c);
    wait_ops();
    operation(OP_SLEW, -64'sd2147483648);
    wait_cycles(50);
    // a sys reset ends the slew and drops new requests
    @(negedge clk_ref);
    snaps.sys_in_reset = 1'b1;
    operation(OP_STEP, 9);
    @(negedge clk_ref);
    snaps.sys_in_reset = 1'b0;
    wait_cycles(10);
    operation(OP_SLEW, 64'sd2147483648);
    wait_cycles(30);
    reseed();
    wait_cycles(10);
    pair(3, rand96());
    wait_cycles(20);
    operation(OP_STEP, 1000);
    wait_cycles(20);
  endtask

  task automatic scenario_reseed();
    // pairs of every age class, a reseed request and a pair in one cycle, a clk_ref
    // reset in the middle, and an operation that lands on the seed cycle
    pair(0, rand96());
    wait_cycles(30);
    for (int i = 0; i < 12; i++) begin
      reseed();
      wait_cycles($urandom_range(0, 5));
      pair((i * 23) % 256, rand96());
      wait_cycles($urandom_range(5, 60));
    end
    @(negedge clk_ref);
    reseed_req = 1'b1;
    snaps.snap_valid = 1'b1;
    @(negedge clk_ref);
    reseed_req = 1'b0;
    snaps.snap_valid = 1'b0;
    wait_cycles(10);
    pair(255, {32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_0000});
    wait_cycles(40);
    ref_reset();
    // request seen in the seed cycle: toggle two cycles before the pair
    reseed();
    @(negedge clk_ref);
    op.kind   = OP_STEP;
    op.amount = 4242;
    wait_cycles(2);
    op_tgl = !op_tgl;
    wait_cycles(1);
    pair(4, rand96());
    wait_cycles(30);
    reseed();
    @(negedge clk_ref);
    op.kind   = OP_SLEW;
    op.amount = -1;
    wait_cycles(2);
    op_tgl = !op_tgl;
    wait_cycles(1);
    pair(4, rand96());
    wait_ops();
  endtask

  task automatic scenario_corr();
    cfg_t c;
    int   slew_lags[6] = '{0, 1, 500, 1022, 1023, 1024};
    // unseeded, then in and right after the seed cycle
    correction(corr_t'(5) <<< 32);
    for (int lag = 0; lag < 5; lag++) begin
      fork
        pair(2, rand96());
        begin
          @(negedge clk_ref);
          wait_cycles(lag);
          pulse_correction(corr_t'(lag + 1) <<< 32);
        end
      join
      wait_cycles(20);
      if (lag < 4) reseed();
    end
    // both signs, the servo's extremes, below one increment and back-to-back
    correction(corr_t'(172) <<< 32);
    wait_cycles(7);
    correction(-(corr_t'(140) <<< 32));
    wait_cycles(7);
    correction(-(corr_t'(3) <<< 30));
    wait_cycles(7);
    correction({1'b0, {(BASE_CORR_W - 17) {1'b1}}, 16'h0000});
    wait_cycles(7);
    correction({1'b1, {(BASE_CORR_W - 1) {1'b0}}});
    wait_cycles(7);
    correction(-corr_t'(1));
    wait_cycles(7);
    @(negedge clk_ref);
    for (int i = 0; i < 4; i++) pulse_correction(random_correction());
    wait_cycles(7);
    // with steps, from two cycles before the request to after the step lands
    for (int lag = -2; lag <= 4; lag++) begin
      operation_corrected(OP_STEP, 1000 + lag, lag,
                          (lag % 2 == 0) ? -(corr_t'(77) <<< 32) : corr_t'(55) <<< 32);
    end
    operation_corrected(OP_STEP, -5, 0, corr_t'(9) <<< 32);
    for (int i = 0; i < 4; i++) begin
      operation_corrected(OP_STEP, longint'($urandom()) << (i * 8), 0, random_correction());
    end
    // with slews at 1 ns per 1,024 ticks: first term, middle, last term and after
    c = cfg_now;
    c.sec_inc = 40'h01_0000_0000;
    c.slew_rate = 11'd1024;
    load(c);
    wait_cycles(5);
    foreach (slew_lags[i]) begin
      operation_corrected(OP_SLEW, (i % 2 == 0) ? 64'sd1 : -64'sd1, slew_lags[i],
                          (i % 3 == 0) ? -(corr_t'(2) <<< 32) : corr_t'(7) <<< 31);
      wait_ops();
    end
    // around slot boundaries, alone and with a trim change in the same cycle
    for (int i = 0; i < 7; i++) begin
      correction_at_count(SLOT_TICKS_LOG2'(1019 + i), random_correction());
      fork
        correction_at_count(SLOT_TICKS_LOG2'(1019 + i), random_correction());
        begin
          @(negedge clk_ref);
          while (tick_count[SLOT_TICKS_LOG2-1:0] != SLOT_TICKS_LOG2'(1019 + i)) @(negedge clk_ref);
          trim = $urandom();
        end
      join
    end
    // with a load that changes the increment, and in a reseed cycle
    c = cfg_now;
    c.sec_inc = SEC_INC_RESET;
    c.slew_rate = SLEW_RATE_RESET;
    fork
      load(c);
      correction(-(corr_t'(11) <<< 32));
    join
    wait_cycles(10);
    fork
      reseed();
      correction(corr_t'(13) <<< 32);
    join
    correction(corr_t'(17) <<< 32);
    wait_cycles(5);
    pair(3, rand96());
    wait_cycles(10);
    correction(corr_t'(19) <<< 32);
    wait_cycles(20);
    // the pair above is too close to the correction before it, and the reseed takes this one
    flagged_pair(3, rand96(), 1'b1, 1'b0, 1'b0);
    wait_cycles(20);
  endtask

  // Follow pairs every 16 ticks at random ages
  task automatic follow_pairs(input int unsigned count);
    for (int i = 0; i < count; i++) begin
      automatic int unsigned age = $urandom_range(0, 24);
      wait_cycles(15);
      follow_pair(age, pair_deviation());
    end
  endtask

  task automatic scenario_follow();
    cfg_t c;
    // unseeded, a follow pair seeds
    @(negedge clk_ref);
    pulse_follow(2, rand96(), 1'b1);
    wait_cycles(30);
    c = cfg_now;
    c.xc_latency = 32'h0004_0000 + $urandom_range(0, 2 ** 16);
    load(c);
    wait_cycles(10);
    watch_valid = 1'b1;

    // plain follows, with a trim change inside the servo's reset clamp and a large jump
    // either way
    follow_pairs(20);
    trim = trim_t'(longint'($urandom_range(0, 2 * SERVO_CLAMP_RESET)) - SERVO_CLAMP_RESET);
    follow_pairs(5);
    follow_pair(3, longint'(1000) <<< 32);
    wait_cycles(30);
    follow_pairs(5);

    // the first follow after the distrust takes back the drift gathered before it
    follow_pair(3, -(longint'(100) <<< 32));
    wait_cycles(30);
    follow_pairs(5);

    // around slot boundaries, where the pipeline rebases as well
    for (int i = 0; i < 8; i++) begin
      @(negedge clk_ref);
      while (tick_count[SLOT_TICKS_LOG2-1:0] != SLOT_TICKS_LOG2'(1019 + i)) @(negedge clk_ref);
      follow_pair($urandom_range(0, 24), pair_deviation());
    end

    // pairs without a usable source are ignored
    @(negedge clk_ref);
    pulse_follow(5, rand96(), 1'b0);
    wait_cycles(15);
    @(negedge clk_ref);
    pulse_follow(5, wide_t'(3) << 16, 1'b1);
    wait_cycles(15);

    // slews at the maximum rate in both directions, followed all the way
    c = cfg_now;
    c.slew_rate = SLEW_RATE_MAX;
    load(c);
    wait_cycles(5);
    for (int sign = 0; sign < 2; sign++) begin
      operation(OP_SLEW, (sign == 0) ? 64'sd12 : -64'sd12);
      while (op_busy) follow_pairs(1);
      follow_pairs(2);
    end

    // a pair older than a step is skipped, a younger one is taken
    for (int lag = 0; lag < 6; lag++) begin
      @(negedge clk_ref);
      op.kind   = OP_STEP;
      op.amount = 500 + lag;
      wait_cycles(2);
      op_tgl = !op_tgl;
      wait_cycles(lag * 3);
      follow_pair(10, pair_deviation());
      wait_cycles(15);
      follow_pair(0, pair_deviation());
      follow_pairs(2);
    end

    // a reseed in the same cycle wins and drops valid
    watch_valid = 1'b0;
    @(negedge clk_ref);
    reseed_req = 1'b1;
    pulse_follow(4, rand96(), 1'b1);
    reseed_req = 1'b0;
    wait_cycles(10);
    pair(3, rand96());
    wait_cycles(10);
    follow_pairs(5);
    wait_cycles(20);
  endtask

  // Source time of the tick age ticks back, as the output would show it, shifted by
  // shift_ns. A source that lags by a clk_sys stall has a negative shift.
  function automatic wide_t source_of(input int unsigned age, input longint shift_ns);
    return value[slot(tick_count-age)] + (wide_t'(cfg.active.xc_latency) << 16) +
        wide_t'(shift_ns <<< 32);
  endfunction

  task automatic scenario_stale();
    // an unseeded secondary seeds from a stale source
    flagged_pair(2, rand96(), 1'b1, 1'b1, 1'b0);
    wait_cycles(30);

    // reseeds whose ref_lost pair has a stale source or none wait for a usable pair, over
    // further unusable pairs and a follow request
    for (int i = 0; i < 12; i++) begin
      automatic bit src_valid = (i % 3) == 0;
      automatic bit src_stale = (i % 3) != 1;
      wait_cycles($urandom_range(15, 40));
      flagged_pair($urandom_range(0, 24), source_of(0, -longint'($urandom_range(60, 3000))),
                   src_valid, src_stale, 1'b1);
      for (int j = 0; j < i % 3; j++) begin
        wait_cycles(15);
        flagged_pair($urandom_range(0, 24), source_of(0, -longint'($urandom_range(60, 3000))),
                     1'b1, 1'b1, 1'b0);
      end
      if (i % 4 == 0) begin
        wait_cycles(15);
        @(negedge clk_ref);
        pulse_follow(3, source_of(3, 2), 1'b1);
      end
      wait_cycles(15);
      begin
        automatic int unsigned age = $urandom_range(0, 24);
        flagged_pair(age, source_of(age, longint'($urandom_range(0, 4)) - 2), 1'b1, 1'b0, 1'b0);
      end
      wait_cycles(20);
    end

    // a usable ref_lost pair reseeds at once
    flagged_pair(3, source_of(3, 1), 1'b1, 1'b0, 1'b1);
    wait_cycles(30);

    // a follow skips a stale source
    @(negedge clk_ref);
    pulse_follow(3, source_of(3, -500), 1'b1, 1'b1);
    wait_cycles(30);

    // a clk_ref reset ends a due reseed, and the seed after it takes a stale source
    flagged_pair(2, source_of(2, -400), 1'b1, 1'b1, 1'b1);
    wait_cycles(5);
    ref_reset();
    flagged_pair(2, rand96(), 1'b1, 1'b1, 1'b0);
    wait_cycles(30);

    // random source flags under reseed requests, steps and slews
    stale_one_in = 3;
    for (int i = 0; i < 30; i++) begin
      case ($urandom_range(0, 3))
        0: operation(OP_STEP, longint'($urandom_range(0, 5000)));
        1: begin
          operation(OP_SLEW, longint'($urandom_range(0, 4)) - 2);
          wait_ops();
        end
        default: begin
          reseed();
          wait_cycles($urandom_range(0, 5));
          pair($urandom_range(0, 40), rand96());
          wait_cycles($urandom_range(5, 40));
          pair($urandom_range(0, 40), rand96());
        end
      endcase
      wait_cycles($urandom_range(5, 60));
    end
    wait_cycles(20);
  endtask

  // Pairs against the newest step or correction
  //
  // A step or a correction taken in cycle c lands on tick c+3. The source of a tick before
  // it does not hold it, and neither may the source of the next two ticks, so pairs for
  // those ticks are given a source without it.

  task automatic at_count(input longint unsigned at);
    @(negedge clk_ref);
    while (tick_count < at) @(negedge clk_ref);
    if (tick_count != at) begin
      $display("TEST FAILED: stimulus for count %0d at count %0d", at, tick_count);
      $fatal(1, "stimulus");
    end
  endtask

  // Step of amount ns, the request seen in cycle c
  task automatic take_step(input longint amount, output longint unsigned c);
    @(negedge clk_ref);
    op.kind   = OP_STEP;
    op.amount = amount;
    wait_cycles(2);
    op_tgl = !op_tgl;
    c = tick_count + 2;
  endtask

  // Correction of amount ns in cycle c
  task automatic take_correction(input longint amount, output longint unsigned c);
    @(negedge clk_ref);
    c = tick_count;
    pulse_correction(corr_t'(amount) <<< 32);
  endtask

  // A pair from this negedge, with a valid source
  task automatic pair_now(input int unsigned age, input wide_t src, input bit src_stale,
                          input bit ref_lost, input bit follow);
    snaps.snap_valid     = 1'b1;
    snaps.snap.tick      = tick_num_t'(tick_count) - tick_num_t'(age);
    snaps.snap.src_time  = src;
    snaps.snap.src_valid = 1'b1;
    snaps.snap.src_stale = src_stale;
    reseed_req           = ref_lost;
    follow_req           = follow;
    @(negedge clk_ref);
    snaps.snap_valid = 1'b0;
    reseed_req       = 1'b0;
    follow_req       = 1'b0;
  endtask

  // A pair in cycle at whose source is the model's time of its tick shifted by shift_ns
  task automatic pair_at(input longint unsigned at, input int unsigned age, input longint shift_ns,
                         input bit src_stale, input bit ref_lost, input bit follow);
    at_count(at);
    pair_now(age, source_of(age, shift_ns), src_stale, ref_lost, follow);
  endtask

  task automatic scenario_step_reseed();
    longint unsigned c;
    flagged_pair(2, rand96(), 1'b1, 1'b0, 1'b0);
    wait_cycles(30);

    // a ref_lost pair for the apply tick of a step taken two cycles before it is skipped,
    // and the next pair reseeds
    take_step(1000, c);
    pair_at(c + 5, 3, 0, 1'b0, 1'b1, 1'b0);
    pair_at(c + 21, 3, 1, 1'b0, 1'b0, 1'b0);
    wait_cycles(30);

    // the same with corrections, one with the pair for the landing tick
    take_correction(300, c);
    pair_at(c + 5, 3, 0, 1'b0, 1'b1, 1'b0);
    pair_at(c + 21, 3, -1, 1'b0, 1'b0, 1'b0);
    wait_cycles(30);
    take_correction(-250, c);
    pair_at(c + 4, 1, 250, 1'b0, 1'b1, 1'b0);
    pair_at(c + 20, 2, 1, 1'b0, 1'b0, 1'b0);
    wait_cycles(30);

    // a waiting reseed skips a usable pair just after a step or a correction
    flagged_pair(2, source_of(2, -500), 1'b1, 1'b1, 1'b1);
    take_step(700, c);
    pair_at(c + 4, 0, -700, 1'b0, 1'b0, 1'b0);
    pair_at(c + 20, 2, 0, 1'b0, 1'b0, 1'b0);
    wait_cycles(30);
    flagged_pair(2, source_of(2, -500), 1'b1, 1'b1, 1'b1);
    take_correction(90, c);
    pair_at(c + 6, 1, -90, 1'b0, 1'b0, 1'b0);
    pair_at(c + 22, 1, 0, 1'b0, 1'b0, 1'b0);
    wait_cycles(30);

    // a pair two ticks after the landing tick is skipped, one three ticks after is taken,
    // by a waiting reseed and at once
    take_step(900, c);
    pair_at(c + 7, 2, -900, 1'b0, 1'b1, 1'b0);
    take_step(800, c);
    pair_at(c + 8, 2, 2, 1'b0, 1'b0, 1'b0);
    wait_cycles(30);
    take_step(600, c);
    pair_at(c + 6, 0, -1, 1'b0, 1'b1, 1'b0);
    wait_cycles(30);
    take_correction(100, c);
    pair_at(c + 9, 4, -100, 1'b0, 1'b1, 1'b0);
    take_correction(-40, c);
    pair_at(c + 9, 3, 2, 1'b0, 1'b0, 1'b0);
    wait_cycles(30);
    take_correction(70, c);
    pair_at(c + 6, 0, 1, 1'b0, 1'b1, 1'b0);
    wait_cycles(30);

    // the newest of a step and a correction counts
    take_step(500, c);
    at_count(c + 3);
    take_correction(30, c);
    pair_at(c + 7, 2, -30, 1'b0, 1'b1, 1'b0);
    pair_at(c + 23, 2, 0, 1'b0, 1'b0, 1'b0);
    wait_cycles(30);

    // a step or a correction in the cycle of the reseed is kept
    take_step(400, c);
    pair_at(c, 3, 0, 1'b0, 1'b1, 1'b0);
    wait_cycles(30);
    @(negedge clk_ref);
    c = tick_count + 2;
    fork
      begin
        at_count(c);
        pulse_correction(corr_t'(60) <<< 32);
      end
      pair_at(c, 2, 0, 1'b0, 1'b1, 1'b0);
    join
    wait_cycles(30);

    // a correction dropped in the cycle after a reseed does not count
    @(negedge clk_ref);
    c = tick_count + 2;
    fork
      begin
        at_count(c + 1);
        pulse_correction(corr_t'(20) <<< 32);
      end
      pair_at(c, 2, 0, 1'b0, 1'b1, 1'b0);
    join
    pair_at(c + 5, 0, 0, 1'b0, 1'b1, 1'b0);
    wait_cycles(30);
  endtask

  task automatic scenario_step_seed();
    longint unsigned c;
    // unseeded: a step taken before the first pair, whose tick is the landing tick
    take_step(1000, c);
    at_count(c + 4);
    pair_now(1, rand96(), 1'b0, 1'b0, 1'b0);
    at_count(c + 20);
    pair_now(2, rand96(), 1'b0, 1'b0, 1'b0);
    wait_cycles(30);

    // after a clk_ref reset: two ticks after the landing tick skipped, three taken. The
    // toggle level left over from before the reset asks for nothing.
    op.kind = OP_NONE;
    ref_reset();
    take_step(400, c);
    at_count(c + 7);
    pair_now(2, rand96(), 1'b0, 1'b0, 1'b0);
    take_step(300, c);
    at_count(c + 6);
    pair_now(0, rand96(), 1'b1, 1'b0, 1'b0);
    wait_cycles(30);

    // a step in the cycle of the first pair is kept
    op.kind = OP_NONE;
    ref_reset();
    take_step(200, c);
    at_count(c);
    pair_now(1, rand96(), 1'b0, 1'b0, 1'b0);
    wait_cycles(30);

    // a correction while unseeded is dropped and does not count
    op.kind = OP_NONE;
    ref_reset();
    take_correction(50, c);
    at_count(c + 4);
    pair_now(1, rand96(), 1'b0, 1'b0, 1'b0);
    wait_cycles(30);

    // a reseed skips the pair for the apply tick of a step
    take_step(100, c);
    pair_at(c + 5, 3, 0, 1'b0, 1'b1, 1'b0);
    pair_at(c + 21, 3, 0, 1'b0, 1'b0, 1'b0);
    wait_cycles(30);
  endtask

  task automatic scenario_step_follow();
    cfg_t c_cfg;
    longint unsigned c;
    @(negedge clk_ref);
    pulse_follow(2, rand96(), 1'b1);
    wait_cycles(30);
    c_cfg = cfg_now;
    c_cfg.xc_latency = 32'h0004_0000 + $urandom_range(0, 2 ** 16);
    load(c_cfg);
    wait_cycles(10);
    watch_valid = 1'b1;
    follow_pairs(3);

    // a follow pair for the apply tick of a correction is skipped, the correction is kept
    take_correction(150, c);
    pair_at(c + 5, 3, 0, 1'b0, 1'b0, 1'b1);
    follow_pairs(2);
    take_correction(-150, c);
    pair_at(c + 4, 1, 150, 1'b0, 1'b0, 1'b1);
    follow_pairs(2);

    // two ticks after the landing tick skipped, three taken, for corrections and steps
    take_correction(120, c);
    pair_at(c + 7, 2, -120, 1'b0, 1'b0, 1'b1);
    take_correction(80, c);
    pair_at(c + 8, 2, 2, 1'b0, 1'b0, 1'b1);
    follow_pairs(2);
    take_step(700, c);
    pair_at(c + 7, 2, -700, 1'b0, 1'b0, 1'b1);
    take_step(600, c);
    pair_at(c + 8, 2, -2, 1'b0, 1'b0, 1'b1);
    follow_pairs(2);

    // the newest of a step and a correction counts, either way round
    take_step(500, c);
    at_count(c + 3);
    take_correction(30, c);
    pair_at(c + 5, 0, -30, 1'b0, 1'b0, 1'b1);
    follow_pairs(2);
    take_correction(30, c);
    take_step(500, c);
    pair_at(c + 5, 0, -500, 1'b0, 1'b0, 1'b1);
    follow_pairs(2);

    // a correction in the cycle of a follow pair is kept
    @(negedge clk_ref);
    c = tick_count + 2;
    fork
      begin
        at_count(c);
        pulse_correction(corr_t'(45) <<< 32);
      end
      pair_at(c, 2, 1, 1'b0, 1'b0, 1'b1);
    join
    follow_pairs(3);
    wait_cycles(20);
  endtask

  // A clk_sys reset as clk_ref sees it: the register unit returns the toggle to 0 with kind
  // OP_NONE. A real request seen while clk_ref sees the reset (one left on the bus of a clk_sys
  // that stopped in its reset, or a stale one) is dropped too, and op_ack still follows the
  // toggle. A slew running when the reset comes ends there.
  task automatic sys_reset_drop();
    @(negedge clk_ref);
    op.kind   = OP_NONE;
    op.amount = '0;
    op_tgl    = 1'b0;
  endtask

  task automatic scenario_sys_reset_ops();
    cfg_t c;
    pair(1, rand96());
    wait_cycles(20);
    c = cfg_now;
    c.sec_inc = SEC_INC_RESET;
    c.slew_rate = 11'd1000;
    load(c);
    wait_cycles(5);
    for (int i = 0; i < 6; i++) begin
      longint amount;
      // the toggle stands at 1 when the reset comes, so the reset moves it
      operation(OP_STEP, longint'($urandom_range(1, 100000)));
      if (op_tgl) operation(OP_STEP, 3);
      // a slew runs into the reset
      operation(OP_SLEW, 64'sd2000000);
      wait_cycles($urandom_range(5, 30));
      @(negedge clk_ref);
      snaps.sys_in_reset = 1'b1;
      wait_cycles($urandom_range(0, 2));
      sys_reset_drop();
      wait_cycles(2 + $urandom_range(0, 3));
      // a real request while the reset is still seen
      amount = (i % 3 == 2) ? longint'($urandom_range(1, 3)) : longint'($urandom_range(1, 100000));
      @(negedge clk_ref);
      op.kind   = (i % 3 == 2) ? OP_SLEW : OP_STEP;
      op.amount = amount;
      wait_cycles(1);
      op_tgl = !op_tgl;
      wait_cycles(2 + $urandom_range(0, 2));
      @(negedge clk_ref);
      snaps.sys_in_reset = 1'b0;
      wait_cycles(6);
      wait_ops();
      sys_reset_drop();
      wait_cycles(6);
    end
    check(drops_in_reset >= 6, $sformatf("%0d requests dropped in the reset", drops_in_reset));
    check(reset_cancels >= 6, $sformatf("%0d slews ended by the reset", reset_cancels));
    check(acks_dropped >= 12, $sformatf("%0d dropped requests", acks_dropped));
    check(acks_with_apply >= 12, $sformatf("%0d taken requests", acks_with_apply));
  endtask

  task automatic scenario_random();
    bit done = 1'b0;
    pair(1, rand96());
    // corrections at random times, over operations, loads and reseeds
    fork
      while (!done) begin
        wait_cycles($urandom_range(0, 40));
        pulse_correction(random_correction());
      end
    join_none
    for (int i = 0; i < 80; i++) begin
      cfg_t c;
      case ($urandom_range(
          0, 5
      ))
        0: operation(OP_STEP, longint'({$urandom(), $urandom()}) >>> $urandom_range(1, 40));
        1: begin
          operation(OP_SLEW, longint'($urandom_range(0, 4)) - 2);
          wait_ops();
        end
        2: begin
          c = cfg_now;
          c.sec_inc = {8'($urandom_range(10, 30)), $urandom()};
          c.slew_rate = 11'($urandom_range(200, 1048));
          load(c);
        end
        3: trim = $urandom();
        4: begin
          reseed();
          wait_cycles($urandom_range(0, 20));
          pair($urandom_range(0, 40), rand96());
          // further pairs at the pair interval while a correction keeps the reseed waiting
          for (int p = 0; p < 3 && model_due; p++) begin
            wait_cycles(15);
            pair($urandom_range(0, 8), rand96());
          end
        end
        default: wait_cycles($urandom_range(1, 300));
      endcase
    end
    done = 1'b1;
    wait_cycles(20);
  endtask

  initial begin
    checks = 0;
    errors = 0;
    value_checks = 0;
    seeds = 0;
    steps = 0;
    slews = 0;
    applies = 0;
    corrections = 0;
    corr_dropped = 0;
    corr_with_step = 0;
    corr_with_slew = 0;
    corr_checks = 0;
    cycle = 0;
    follows = 0;
    follows_in_slew = 0;
    follow_skips_step = 0;
    follow_skips_source = 0;
    watch_valid = 1'b0;
    valid_drops = 0;
    due_cycles = 0;
    due_bundle_valid = 0;
    reseeds = 0;
    reseeds_waited = 0;
    stale_seeds = 0;
    stale_one_in = 0;
    seed_skips = 0;
    reseed_skips = 0;
    reseed_skips_corr = 0;
    follow_skips_corr = 0;
    taken_at_3 = 0;
    skipped_at_2 = 0;
    acks_with_apply = 0;
    acks_dropped = 0;
    drops_in_reset = 0;
    reset_cancels = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    process::self().srandom(seed);
    rst_n = 1'b0;
    cfg_now = cfg_reset();
    cfg.active = cfg_now;
    cfg.load = 1'b0;
    trim = '0;
    base_corr = '0;
    base_corr_valid = 1'b0;
    op = '{kind: OP_NONE, amount: '0};
    op_tgl = 1'b0;
    reseed_req = 1'b0;
    follow_req = 1'b0;
    snaps.snap_valid = 1'b0;
    snaps.snap = '0;
    snaps.act_code = '0;
    snaps.ref_gap = 1'b0;
    snaps.sys_in_reset = 1'b0;
    snaps.sys_faults = '0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(3);
    case (scenario)
      "basic": scenario_basic();
      "ops": scenario_ops();
      "reseed": scenario_reseed();
      "random": scenario_random();
      "corr": scenario_corr();
      "follow": scenario_follow();
      "stale": scenario_stale();
      "step_reseed": scenario_step_reseed();
      "step_seed": scenario_step_seed();
      "step_follow": scenario_step_follow();
      "sys_reset_ops": scenario_sys_reset_ops();
      default: begin
        $display("TEST FAILED: unknown scenario %s", scenario);
        $fatal(1, "scenario");
      end
    endcase
    wait_cycles(10);
    $display(
        "scenario %s: %0d checks, %0d value checks, %0d seeds, %0d applies, %0d steps, %0d slews",
        scenario, checks, value_checks, seeds, applies, steps, slews);
    $display(
        "corrections: %0d taken, %0d dropped, %0d with a step, %0d in a slew, %0d checked on the bundle",
        corrections, corr_dropped, corr_with_step, corr_with_slew, corr_checks);
    // the correction scenarios must have reached every case they aim at
    if (scenario == "corr" && !(corr_checks > 30 && corr_dropped > 2 && corr_with_step > 4 &&
                                corr_with_slew > 4)) begin
      errors++;
      $display("TEST FAILED: correction cases not reached");
    end
    if (scenario == "follow") begin
      $display("follows: %0d taken, %0d in a slew, %0d skipped after a step, %0d without a source",
               follows, follows_in_slew, follow_skips_step, follow_skips_source);
      if (valid_drops != 0) begin
        errors++;
        $display("TEST FAILED: sec_valid low in %0d cycles of follows", valid_drops);
      end
      if (!(follows > 60 && follows_in_slew > 10 && follow_skips_step > 2 &&
            follow_skips_source == 2)) begin
        errors++;
        $display("TEST FAILED: follow cases not reached");
      end
    end
    if (scenario == "stale") begin
      $display("reseeds: %0d taken, %0d after waiting, %0d cycles due, %0d of them with a valid bundle",
               reseeds, reseeds_waited, due_cycles, due_bundle_valid);
      $display("seeds from a stale source when unseeded: %0d, follows skipped for the source: %0d",
               stale_seeds, follow_skips_source);
      if (!(reseeds_waited >= 12 && due_bundle_valid > 300 && stale_seeds >= 2 &&
            follow_skips_source >= 1)) begin
        errors++;
        $display("TEST FAILED: stale source cases not reached");
      end
    end
    if (scenario.substr(0, 4) == "step_") begin
      $display("pairs skipped for a step or correction: %0d seeds, %0d reseeds (%0d %s",
               seed_skips, reseed_skips, reseed_skips_corr,
               $sformatf("for a correction), %0d follows (%0d for a correction)",
                         follow_skips_step, follow_skips_corr));
      $display("pairs three ticks after the landing tick taken: %0d, two ticks after skipped: %0d",
               taken_at_3, skipped_at_2);
      $display("reseeds: %0d taken, %0d after waiting, follows: %0d taken", reseeds,
               reseeds_waited, follows);
      if (valid_drops != 0) begin
        errors++;
        $display("TEST FAILED: sec_valid low in %0d cycles of follows", valid_drops);
      end
      if (!((scenario == "step_reseed" && reseed_skips >= 8 && reseed_skips_corr >= 5 &&
             reseeds_waited >= 8 && taken_at_3 >= 4 && skipped_at_2 >= 3) ||
            (scenario == "step_seed" && seed_skips >= 2 && reseed_skips >= 1 &&
             taken_at_3 >= 1 && skipped_at_2 >= 1) ||
            (scenario == "step_follow" && follow_skips_corr >= 4 && follow_skips_step >= 6 &&
             taken_at_3 >= 2 && skipped_at_2 >= 2))) begin
        errors++;
        $display("TEST FAILED: step and correction cases not reached");
      end
    end
    if (scenario == "random" && corr_checks < 50) begin
      errors++;
      $display("TEST FAILED: too few random corrections checked");
    end
    if (errors == 0 && value_checks > 100 && seeds > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule

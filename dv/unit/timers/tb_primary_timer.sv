// Unit test of the primary timer against a cycle model in plain 96-bit arithmetic
module tb_primary_timer;
  import wtb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned HIST = 256;
  localparam int unsigned INC_LAG = 3;
  localparam int unsigned OP_LAG = 4;
  localparam int unsigned LOAD_LAG = 4;
  localparam int unsigned STEP_LAG = 26;
  localparam longint unsigned WATCHDOG_CYCLES = 400000;

  typedef logic [95:0] wide_t;

  // Clock, reset and the unit
  logic clk_sys;
  logic rst_n;
  op_t op;
  logic op_apply;
  logic reload_req;
  time_t time_out;
  logic time_valid;
  logic slew_busy;
  logic slew_done;
  logic reload_done;

  wtb_tick_if ticks ();
  wtb_cfg_if cfg ();

  initial begin
    clk_sys = 1'b0;
    forever #1.389 clk_sys = !clk_sys;
  end

  wtb_primary_timer u_dut (
      .clk_sys    (clk_sys),
      .rst_n      (rst_n),
      .ticks      (ticks.sink),
      .cfg        (cfg.dst),
      .op         (op),
      .op_apply   (op_apply),
      .reload_req (reload_req),
      .time_out   (time_out),
      .time_valid (time_valid),
      .slew_busy  (slew_busy),
      .slew_done  (slew_done),
      .reload_done(reload_done)
  );


  // Check bookkeeping
  longint unsigned checks;
  longint unsigned errors;
  longint unsigned cycle;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("TEST FAILED: cycle %0d %s", cycle, what);
    end
  endtask

  // Model state
  //
  // P(t+1) = P(t) + inc(t-3) + step(t) + slew(t) for the output P, where step(t) and
  // slew(t) are the operation terms of the advance from t to t+1. A load observed in
  // cycle T sets P(T+4) = sec_time + lat + 4 * inc(T), and the first tick after a reset
  // never loads. A slew observed in cycle T adds its terms from the advance T+4 on, the
  // term of advance t is min(remainder, s(t-3)), and slew_busy covers the cycles t-3 of
  // its terms, slew_done the cycle t-2 of the last one.
  //
  // op_apply is the register unit's completion, with the observed tick. At tick A the bundle
  // carries op_apply too. A late one (clk_sys skipped A) comes with a later tick, whose
  // secondary time already holds a step, so a late step on a tick that loads is not added.
  wide_t           model_time;
  bit              model_started;
  bit              model_tick_seen;
  bit              model_loaded;
  bit              model_valid;
  wide_t           inc_hist        [HIST];
  wide_t           step_hist       [HIST];
  wide_t           step_adv        [HIST];
  bit              load_at         [HIST];
  wide_t           load_value      [HIST];
  bit              busy_exp        [HIST];
  bit              done_exp        [HIST];
  bit              busy_seen       [HIST];
  bit              done_seen       [HIST];
  longint unsigned step_change_at;
  wide_t           step_pending;
  wide_t           step_now;
  bit              slew_on;
  bit              slew_neg;
  wide_t           slew_rem;
  longint unsigned slew_from;
  bit              cancel_set;
  longint unsigned cancel_at;
  longint unsigned slews_done;
  longint unsigned steps_seen;
  longint unsigned loads_seen;
  longint unsigned late_steps;
  longint unsigned late_steps_loaded;
  longint unsigned late_slews;

  function automatic wide_t slew_step_of(inc_t inc, logic [SLEW_RATE_W-1:0] rate);
    wide_t product;
    product = wide_t'(inc) * wide_t'(rate);
    return product >> SLEW_RATE_SHIFT;
  endfunction

  function automatic int unsigned slot(longint unsigned at);
    return int'(at % HIST);
  endfunction

  always @(posedge clk_sys) begin
    if (!rst_n) begin
      model_started   = 1'b0;
      model_tick_seen = 1'b0;
      model_loaded    = 1'b0;
      model_valid     = 1'b0;
      slew_on         = 1'b0;
      cancel_set      = 1'b0;
      step_change_at  = cycle + STEP_LAG;
      step_pending    = slew_step_of(cfg.active.pri_inc, cfg.active.slew_rate);
      step_now        = '0;
      for (int i = 0; i < HIST; i++) begin
        step_adv[i]  = '0;
        load_at[i]   = 1'b0;
        busy_exp[i]  = 1'b0;
        done_exp[i]  = 1'b0;
        step_hist[i] = '0;
        inc_hist[i]  = '0;
      end
    end else begin
      automatic int unsigned t = slot(cycle);
      automatic wide_t advance;
      automatic wide_t lat;
      automatic bit load_now_m;

      // inputs of this cycle
      inc_hist[t] = wide_t'(cfg.active.pri_inc);
      if (cycle == step_change_at) step_now = step_pending;
      step_hist[t] = step_now;
      if (cfg.load) begin
        step_change_at = cycle + STEP_LAG;
        step_pending   = slew_step_of(cfg.active.pri_inc, cfg.active.slew_rate);
      end
      busy_seen[t] = slew_busy;
      done_seen[t] = slew_done;
      busy_exp[slot(cycle+4)] = 1'b0;
      done_exp[slot(cycle+4)] = 1'b0;

      // outputs of this cycle
      if (load_at[t]) begin
        model_time    = load_value[t];
        model_started = 1'b1;
        model_valid   = 1'b1;
        load_at[t]    = 1'b0;
        check(reload_done, "reload_done missing");
      end else begin
        check(!reload_done, "unexpected reload_done");
      end
      check(time_valid == model_valid, $sformatf("time_valid %0b expected %0b", time_valid,
                                                 model_valid));
      if (model_started) begin
        check(time_out == model_time, $sformatf("time %h expected %h", time_out, model_time));
      end

      // tick decode
      lat = wide_t'(cfg.active.xc_latency) << 16;
      // the first tick after a reset is never loaded
      load_now_m = ticks.tick && model_tick_seen && ticks.bundle.valid &&
          (reload_req || (!model_loaded && !ticks.bundle.op_apply));
      if (ticks.tick) model_tick_seen = 1'b1;
      if (load_now_m) begin
        load_at[slot(cycle+LOAD_LAG)]    = 1'b1;
        load_value[slot(cycle+LOAD_LAG)] = wide_t'(ticks.bundle.sec_time) + lat + 4 * inc_hist[t];
        model_loaded                     = 1'b1;
        model_valid                      = 1'b0;
        loads_seen++;
      end
      if (op_apply && op.kind == OP_STEP && op.amount >= 0) begin
        automatic bit late = !ticks.bundle.op_apply;
        if (late && load_now_m) begin
          late_steps_loaded++;
        end else begin
          step_adv[slot(cycle+OP_LAG)] = wide_t'(op.amount) << 32;
          steps_seen++;
          if (late) late_steps++;
        end
      end
      if (op_apply && op.kind == OP_SLEW && !ticks.ref_in_reset) begin
        if (!ticks.bundle.op_apply) late_slews++;
        slew_on    = 1'b1;
        cancel_set = 1'b0;
        slew_neg   = op.amount < 0;
        slew_rem   = wide_t'(op.amount < 0 ? -op.amount : op.amount) << 32;
        slew_from  = cycle + OP_LAG;
      end
      if (ticks.ref_in_reset && slew_on && !cancel_set && cycle + 3 >= slew_from) begin
        cancel_set = 1'b1;
        cancel_at  = cycle;
      end

      // advance from this cycle to the next
      advance = inc_hist[slot(cycle+HIST-INC_LAG)] + step_adv[t];
      step_adv[t] = '0;
      if (slew_on && cycle >= slew_from) begin
        automatic wide_t s = step_hist[slot(cycle+HIST-INC_LAG)];
        automatic bit last = (slew_rem <= s) || (cancel_set && cancel_at + 3 == cycle);
        automatic wide_t term = (slew_rem <= s) ? slew_rem : s;
        advance = slew_neg ? advance - term : advance + term;
        slew_rem = slew_rem - term;
        busy_exp[slot(cycle-3)] = 1'b1;
        if (last) begin
          slew_on = 1'b0;
          done_exp[slot(cycle-2)] = 1'b1;
          slews_done++;
        end
      end
      if (model_started) model_time = model_time + advance;

      // busy and done, checked once their model value is final
      if (cycle >= 8) begin
        check(busy_seen[slot(cycle-3)] == busy_exp[slot(cycle-3)],
              $sformatf("slew_busy %0b expected %0b in cycle %0d", busy_seen[slot(cycle-3)],
                        busy_exp[slot(cycle-3)], cycle - 3));
        check(done_seen[slot(cycle-3)] == done_exp[slot(cycle-3)],
              $sformatf("slew_done %0b expected %0b in cycle %0d", done_seen[slot(cycle-3)],
                        done_exp[slot(cycle-3)], cycle - 3));
      end
    end
    // nonblocking, because the watchdog reads it at the same edge
    cycle <= cycle + 1;
  end

  // Watchdog
  always @(posedge clk_sys) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog");
    end
  end

  // Stimulus
  logic            tb_apply;
  cfg_t            cfg_now;

  assign op_apply = tb_apply && ticks.tick;

  tick_num_t       tick_number;
  int unsigned     seed;
  string           scenario;

  function automatic wide_t rand96();
    return {$urandom(), $urandom(), $urandom()};
  endfunction

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk_sys);
  endtask

  // One tick, then the gap to the next one. An optional configuration load follows in
  // the next cycle, as it does when clk_sys sees a load at this tick. Without a gap the
  // next tick comes two cycles after this one, and with next_cycle in the very next cycle,
  // as the bridge delivers it after a stale count.
  // The register unit completes the operation at tick A, whose bundle carries op_apply, or with
  // late at a later tick whose bundle does not (clk_sys skipped A).
  task automatic tick(input bit valid = 1'b1, input wide_t sec = '0, input bit op_apply = 1'b0,
                      input bit sys_reload = 1'b0, input bit reload = 1'b0,
                      input bit do_load = 1'b0, input cfg_t load_cfg = cfg_reset(),
                      input bit no_gap = 1'b0, input bit next_cycle = 1'b0,
                      input bit late = 1'b0);
    tick_bundle_t bundle;
    int unsigned gap;
    bundle            = '0;
    bundle.valid      = valid;
    bundle.op_apply   = op_apply;
    bundle.sys_reload = sys_reload;
    bundle.sec_time   = sec;
    bundle.sec_next   = sec + 96'h14_0000_0000;
    @(negedge clk_sys);
    tick_number++;
    ticks.tick     = 1'b1;
    ticks.tick_num = tick_number;
    ticks.bundle   = bundle;
    reload_req     = reload;
    tb_apply       = op_apply || late;
    if (next_cycle) return;
    @(negedge clk_sys);
    ticks.tick = 1'b0;
    reload_req = 1'b0;
    tb_apply   = 1'b0;
    if (do_load) begin
      cfg_now    = load_cfg;
      cfg.active = load_cfg;
      cfg.load   = 1'b1;
      @(negedge clk_sys);
      cfg.load = 1'b0;
      gap = 4 + $urandom_range(0, 2);
    end else begin
      gap = 5 + $urandom_range(0, 2);
    end
    if (no_gap) gap = 0;
    wait_cycles(gap);
  endtask

  task automatic ticks_plain(input int unsigned count);
    repeat (count) tick(.sec(rand96()));
  endtask

  task automatic load_now(input cfg_t load_cfg);
    @(negedge clk_sys);
    cfg_now    = load_cfg;
    cfg.active = load_cfg;
    cfg.load   = 1'b1;
    @(negedge clk_sys);
    cfg.load = 1'b0;
  endtask

  task automatic do_reset();
    @(negedge clk_sys);
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
  endtask

  task automatic set_op(input op_kind_e kind, input longint amount);
    @(negedge clk_sys);
    op.kind   = kind;
    op.amount = amount;
  endtask

  // Operation with its apply tick a few ticks later, as the register unit and clk_ref do
  task automatic operation(input op_kind_e kind, input longint amount, input bit reload = 1'b0);
    set_op(kind, amount);
    ticks_plain(2);
    tick(.sec(rand96()), .op_apply(1'b1), .reload(reload));
    ticks_plain(1);
  endtask

  task automatic wait_slew();
    int unsigned guard;
    guard = 0;
    wait_cycles(4);
    while (slew_busy && guard < 100000) begin
      ticks_plain(1);
      guard++;
    end
    ticks_plain(2);
  endtask

  // Scenarios
  task automatic scenario_carry();
    wide_t values[$];
    values.push_back({32'h0000_0000, 32'h0000_0000, 32'hFFFF_FFF0});
    values.push_back({32'h0000_0000, 32'hFFFF_FFFF, 32'hFFFF_FFF0});
    values.push_back({32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFF0});
    values.push_back({32'h0000_0001, 32'hFFFF_FFFE, 32'h8000_0000});
    values.push_back({32'h7FFF_FFFF, 32'hFFFF_FFFF, 32'hC000_0000});
    values.push_back({32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0000_0000});
    values.push_back({32'hFFFF_FFFF, 32'hFFFF_FFF0, 32'hFFFF_FFFF});
    values.push_back({32'h0000_0000, 32'hFFFF_FFFF, 32'h0001_0000});
    // first load, then reloads by both causes, with large and zero latency
    tick(.sec(values[0]));
    ticks_plain(3);
    foreach (values[i]) begin
      cfg_t c;
      c = cfg_now;
      c.xc_latency = (i % 3 == 0) ? 32'hFFFF_FFFF : ((i % 3 == 1) ? 32'h0 : XC_LATENCY_RESET);
      c.pri_inc = (i % 2 == 0) ? PRI_INC_RESET : 40'hFF_FFFF_FFFF;
      load_now(c);
      wait_cycles(4);
      tick(.sec(values[i]), .sys_reload(i % 3 == 0), .reload(i % 3 != 1));
      ticks_plain(6);
    end
    // long run across a 64-bit ns wrap with the largest increment
    tick(.sec({32'hFFFF_FFFF, 32'hFFFF_FF00, 32'h0}), .reload(1'b1));
    ticks_plain(40);
  endtask

  task automatic scenario_inc();
    inc_t incs[$];
    incs.push_back(40'h00_0000_0001);
    incs.push_back(40'hFF_FFFF_FFFF);
    incs.push_back(40'h01_0000_0000);
    incs.push_back(PRI_INC_RESET);
    incs.push_back(40'h80_0000_0001);
    incs.push_back(40'h00_FFFF_FFFF);
    tick(.sec(rand96()));
    ticks_plain(3);
    foreach (incs[i]) begin
      cfg_t c;
      c = cfg_now;
      c.pri_inc = incs[i];
      // a load between ticks, one at a tick, and one at a tick that also reloads
      case (i % 3)
        0: begin
          ticks_plain(1);
          wait_cycles(i);
          load_now(c);
        end
        1: tick(.sec(rand96()), .do_load(1'b1), .load_cfg(c));
        default: tick(.sec(rand96()), .reload(1'b1), .do_load(1'b1), .load_cfg(c));
      endcase
      ticks_plain(5);
    end
    // back-to-back loads
    for (int i = 0; i < 20; i++) begin
      cfg_t c;
      c = cfg_now;
      c.pri_inc = {$urandom(), $urandom()};
      load_now(c);
    end
    ticks_plain(10);
  endtask

  task automatic scenario_slew();
    cfg_t c;
    tick(.sec(rand96()));
    // step of exactly 2^22: whole remainders
    c = cfg_now;
    c.pri_inc = 40'h01_0000_0000;
    c.slew_rate = 11'd1024;
    load_now(c);
    ticks_plain(6);
    operation(OP_SLEW, 0);
    wait_slew();
    operation(OP_SLEW, 1);
    wait_slew();
    operation(OP_SLEW, -1);
    wait_slew();
    operation(OP_SLEW, 3);
    wait_slew();
    // maximum rate with the reset increment, remainders not whole
    c = cfg_now;
    c.pri_inc = PRI_INC_RESET;
    c.slew_rate = SLEW_RATE_MAX;
    load_now(c);
    ticks_plain(6);
    operation(OP_SLEW, 2);
    wait_slew();
    operation(OP_SLEW, -5);
    wait_slew();
    // smallest rate with the largest increment
    c = cfg_now;
    c.pri_inc = 40'hFF_FFFF_FFFF;
    c.slew_rate = 11'd1;
    load_now(c);
    ticks_plain(6);
    operation(OP_SLEW, -1);
    wait_slew();
    // loads during a slew change the step, a reload leaves the slew running
    c = cfg_now;
    c.pri_inc = PRI_INC_RESET;
    c.slew_rate = 11'd500;
    load_now(c);
    ticks_plain(6);
    operation(OP_SLEW, 4);
    ticks_plain(20);
    c.slew_rate = 11'd1000;
    tick(.sec(rand96()), .do_load(1'b1), .load_cfg(c));
    ticks_plain(3);
    c.pri_inc = 40'h03_0000_0000;
    load_now(c);
    wait_cycles(30);
    tick(.sec(rand96()), .reload(1'b1));
    wait_slew();
    // largest magnitudes, ended early by a clk_ref reset
    operation(OP_SLEW, -64'sd2147483648);
    ticks_plain(30);
    @(negedge clk_sys);
    ticks.ref_in_reset = 1'b1;
    wait_cycles(3);
    ticks.ref_in_reset = 1'b0;
    ticks_plain(3);
    operation(OP_SLEW, 64'sd2147483648);
    ticks_plain(10);
    @(negedge clk_sys);
    ticks.ref_in_reset = 1'b1;
    wait_cycles(1);
    ticks.ref_in_reset = 1'b0;
    ticks_plain(3);
    // a slew that starts while clk_ref is in reset is dropped
    set_op(OP_SLEW, 7);
    ticks_plain(2);
    @(negedge clk_sys);
    ticks.ref_in_reset = 1'b1;
    tick(.sec(rand96()), .op_apply(1'b1));
    ticks.ref_in_reset = 1'b0;
    ticks_plain(5);
  endtask

  task automatic scenario_step();
    cfg_t c;
    // the first tick after reset never loads, and the next carries op_apply, so the first
    // load waits for the third
    tick(.sec(rand96()));
    set_op(OP_STEP, 100);
    tick(.sec(rand96()), .op_apply(1'b1));
    tick(.sec(rand96()));
    ticks_plain(3);
    operation(OP_STEP, 0);
    operation(OP_STEP, 1);
    operation(OP_STEP, 64'h0000_1234_5678_9ABC);
    operation(OP_STEP, 64'h4000_0000_0000_0000);
    operation(OP_STEP, 64'h7FFF_FFFF_FFFF_FFFF);
    operation(OP_STEP, -5);
    operation(OP_STEP, -64'sd9223372036854775807 - 1);
    // a step at a tick that also reloads is added on top of the load
    operation(OP_STEP, 777, 1'b1);
    // and at a tick that loads a new increment
    set_op(OP_STEP, 12345);
    c = cfg_now;
    c.pri_inc = 40'h05_5555_5555;
    ticks_plain(2);
    tick(.sec(rand96()), .op_apply(1'b1), .do_load(1'b1), .load_cfg(c));
    ticks_plain(5);
    // kind none with op_apply does nothing
    operation(OP_NONE, 99);
  endtask

  // Loads after a reset, each followed at once by the next tick. The first tick after a
  // reset, with or without a reload request, must not load.
  task automatic scenario_reset_load();
    for (int i = 0; i < 8; i++) begin
      do_reset();
      wait_cycles($urandom_range(0, 3));
      tick(.sec(rand96()), .reload(i % 2 == 1), .no_gap(1'b1));
      tick(.sec(rand96()), .reload(i % 4 == 3), .no_gap(1'b1));
      ticks_plain(4);
      tick(.sec(rand96()), .sys_reload(1'b1), .reload(1'b1), .no_gap(1'b1));
      ticks_plain(4);
    end
  endtask

  // Steps and slews with a reload at the tick before the apply tick, at it or at the tick
  // after it. The neighbouring ticks come at the usual distance, two cycles apart, or in
  // consecutive cycles. The bundles follow one secondary, which holds the step from the
  // tick after the apply tick on.
  task automatic scenario_op_reload();
    localparam wide_t TICK_TIME = 96'h14_0000_0000;
    tick(.sec(rand96()));
    ticks_plain(3);
    for (int spacing = 0; spacing < 3; spacing++) begin
      for (int shift = -1; shift <= 1; shift++) begin
        for (int slew = 0; slew < 2; slew++) begin
          wide_t  sec;
          wide_t  after;
          longint amount;
          if (slew) begin
            amount = longint'($urandom_range(1, 3));
            if (shift == 0) amount = -amount;
          end else begin
            amount = longint'($urandom_range(1, 1000000));
          end
          sec   = {32'h0, $urandom(), $urandom()};
          after = slew ? sec + 2 * TICK_TIME : sec + 2 * TICK_TIME + (wide_t'(amount) << 32);
          set_op(slew ? OP_SLEW : OP_STEP, amount);
          ticks_plain(2);
          tick(.sec(sec), .reload(shift == -1), .no_gap(spacing == 1), .next_cycle(spacing == 2));
          tick(.sec(sec + TICK_TIME), .op_apply(1'b1), .reload(shift == 0), .no_gap(spacing == 1),
               .next_cycle(spacing == 2));
          tick(.sec(after), .reload(shift == 1));
          ticks_plain(3);
          if (slew) wait_slew();
        end
      end
    end
    check(steps_seen == 9, $sformatf("%0d steps applied, expected 9", steps_seen));
    check(slews_done == 9, $sformatf("%0d slews ended, expected 9", slews_done));
  endtask

  // Operations whose apply tick A clk_sys skipped: the register unit completes them at the
  // first tick it observes after A, whose bundle does not carry op_apply. A late step is added
  // once, except on a tick that also loads, whose secondary time holds it already. A late slew
  // starts there and absorbs its whole amount. Exact apply ticks keep their timing.
  task automatic scenario_late_op();
    localparam wide_t TICK_TIME = 96'h14_0000_0000;
    cfg_t c;
    longint unsigned steps_before;
    tick(.sec(rand96()));
    ticks_plain(3);
    c = cfg_now;
    c.slew_rate = 11'd1000;
    load_now(c);
    ticks_plain(6);
    // late step between ordinary ticks, and one that arrives right after a stale count
    set_op(OP_STEP, longint'($urandom_range(1, 1000000)));
    ticks_plain(2);
    tick(.sec(rand96()), .late(1'b1));
    ticks_plain(3);
    set_op(OP_STEP, 64'h0000_0012_3456_789A);
    ticks_plain(2);
    tick(.sec(rand96()), .next_cycle(1'b1));
    tick(.sec(rand96()), .late(1'b1));
    ticks_plain(3);
    // late step on a tick that reloads the primary (first tick of a sys_reload episode),
    // with the ticks around it at the usual distance and in consecutive cycles
    for (int spacing = 0; spacing < 3; spacing++) begin
      wide_t sec;
      longint amount;
      amount = longint'($urandom_range(1, 1000000));
      sec = {32'h0, $urandom(), $urandom()};
      set_op(OP_STEP, amount);
      ticks_plain(2);
      tick(.sec(sec), .no_gap(spacing == 1), .next_cycle(spacing == 2));
      tick(.sec(sec + 2 * TICK_TIME + (wide_t'(amount) << 32)), .sys_reload(1'b1), .reload(1'b1),
           .late(1'b1), .no_gap(spacing == 1), .next_cycle(spacing == 2));
      ticks_plain(4);
    end
    // a late step of zero and a negative one change nothing
    set_op(OP_STEP, 0);
    ticks_plain(2);
    tick(.sec(rand96()), .late(1'b1));
    ticks_plain(2);
    set_op(OP_STEP, -7);
    ticks_plain(2);
    tick(.sec(rand96()), .late(1'b1));
    ticks_plain(2);
    // late slews, on a plain tick and on a tick that reloads, both ways
    set_op(OP_SLEW, 3);
    ticks_plain(2);
    tick(.sec(rand96()), .late(1'b1));
    wait_slew();
    set_op(OP_SLEW, -2);
    ticks_plain(2);
    tick(.sec(rand96()), .reload(1'b1), .late(1'b1));
    wait_slew();
    set_op(OP_SLEW, 64'sd2147483648);
    ticks_plain(2);
    tick(.sec(rand96()), .next_cycle(1'b1));
    tick(.sec(rand96()), .late(1'b1));
    ticks_plain(20);
    // ended early by a clk_ref reset like any slew
    @(negedge clk_sys);
    ticks.ref_in_reset = 1'b1;
    wait_cycles(2);
    ticks.ref_in_reset = 1'b0;
    ticks_plain(3);
    // exact apply ticks keep their timing, also next to a late one
    steps_before = steps_seen;
    operation(OP_STEP, 4321);
    operation(OP_STEP, 99, 1'b1);
    operation(OP_SLEW, -1);
    wait_slew();
    check(steps_seen == steps_before + 2, "exact steps added");
    check(late_steps == 3, $sformatf("%0d late steps added, expected 3", late_steps));
    check(late_steps_loaded == 3, $sformatf("%0d late steps on a loading tick, expected 3",
                                            late_steps_loaded));
    check(late_slews == 3, $sformatf("%0d late slews, expected 3", late_slews));
    check(slews_done == 4, $sformatf("%0d slews ended, expected 4", slews_done));
  endtask

  task automatic scenario_random();
    tick(.sec(rand96()));
    for (int i = 0; i < 60; i++) begin
      cfg_t c;
      case ($urandom_range(0, 5))
        0: operation(OP_STEP, longint'({$urandom(), $urandom()}) >>> $urandom_range(1, 40));
        1: begin
          operation(OP_SLEW, longint'($urandom_range(0, 6)) - 3);
          wait_slew();
        end
        2: begin
          c = cfg_now;
          c.pri_inc = {8'($urandom_range(1, 8)), $urandom()};
          c.slew_rate = 11'($urandom_range(200, 1048));
          c.xc_latency = $urandom();
          tick(.sec(rand96()), .do_load(1'b1), .load_cfg(c));
        end
        3: tick(.sec(rand96()), .reload(1'b1));
        4: tick(.sec(rand96()), .reload(1'b1));
        default: ticks_plain($urandom_range(1, 10));
      endcase
    end
    ticks_plain(5);
  endtask

  initial begin
    checks = 0;
    errors = 0;
    cycle = 0;
    slews_done = 0;
    steps_seen = 0;
    loads_seen = 0;
    tick_number = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    process::self().srandom(seed);
    rst_n = 1'b0;
    cfg_now = cfg_reset();
    cfg.active = cfg_now;
    cfg.load = 1'b0;
    ticks.tick = 1'b0;
    ticks.tick_num = '0;
    ticks.bundle = '0;
    ticks.ref_in_reset = 1'b0;
    op = '{kind: OP_NONE, amount: '0};
    reload_req = 1'b0;
    tb_apply = 1'b0;
    late_steps = 0;
    late_steps_loaded = 0;
    late_slews = 0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(3);
    case (scenario)
      "carry": scenario_carry();
      "inc": scenario_inc();
      "slew": scenario_slew();
      "step": scenario_step();
      "random": scenario_random();
      "reset_load": scenario_reset_load();
      "op_reload": scenario_op_reload();
      "late_op": scenario_late_op();
      default: begin
        $display("TEST FAILED: unknown scenario %s", scenario);
        $fatal(1, "scenario");
      end
    endcase
    wait_cycles(10);
    $display("scenario %s: %0d checks, %0d loads, %0d steps, %0d slews", scenario, checks,
             loads_seen, steps_seen, slews_done);
    if (errors == 0 && checks > 0 && loads_seen > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule

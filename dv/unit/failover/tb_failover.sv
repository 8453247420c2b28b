// Unit test of the failover multiplexer with its own models of clk_ref, the secondary,
// the tick crossing and the primary. +test selects the scenario.
module tb_failover;
  timeunit 1ns; timeprecision 1ps;

  import wtb_pkg::*;

  localparam int unsigned OUT_LATENCY = 9;
  localparam int unsigned LOAD_CYCLES = 1;
  localparam int unsigned EARLY_CYCLES = 4;
  localparam int unsigned NEXT_READY_CYCLES = 5;
  localparam int unsigned RELOAD_SETTLE = 4;
  localparam int unsigned STALE_TICKS = 8;
  localparam int unsigned RESTART_HOLD = 16;
  localparam int unsigned CYCLE_MOD = 1024;
  localparam int unsigned HIST = 64;
  localparam real SYS_PERIOD_NS = 1000.0 / 360.0;
  localparam real REF_PERIOD_NS = 20.0;
  localparam time_t NS = time_t'(1) << FRAC_W;
  localparam time_t TICK_STEP = 20 * NS;

  string test_name;
  longint unsigned cycle = 0;
  longint unsigned watchdog_cycles = 64'd4_000_000;
  time_t corr_amount_list[2];
  logic [2:0] trace_state;
  int    checks = 0;
  int    errors = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 40) $display("ERROR: %s (cycle %0d)", what, cycle);
    end
  endtask

  // Clocks
  real  sys_period = SYS_PERIOD_NS;
  logic clk_sys;
  logic clk_ref;

  wtb_osc #(
      .PERIOD_NS(SYS_PERIOD_NS),
      .SALT     (1)
  ) u_sys_osc (
      .clk(clk_sys)
  );

  wtb_osc #(
      .PERIOD_NS(REF_PERIOD_NS),
      .SALT     (2)
  ) u_ref_osc (
      .clk(clk_ref)
  );

  // DUT
  wtb_tick_if tick_if ();
  wtb_cfg_if cfg_if ();

  logic       rst_n = 1'b0;
  logic       sys_lost;
  time_t      pri_time;
  logic       pri_valid;
  logic       lost_ref = 1'b0;
  fault_vec_t sys_faults = '0;
  logic       failover_req_other = 1'b0;
  logic       excursion_tgl = 1'b0;
  logic       manual_to_secondary = 1'b0;
  logic       manual_to_primary = 1'b0;
  time_t      tb_time;
  logic       tb_valid;
  tb_status_t tb_status;
  time_t      src_time;
  logic       src_stale;
  logic       on_secondary;
  logic       span;
  logic       reload_req;
  logic       xc_restart_tgl;
  logic       monotonic_fault;
  logic       both_bad;
  logic       lockstep_mismatch;

  wtb_failover #(
      .EN_LOCKSTEP(1'b1)
  ) dut (
      .clk_sys            (clk_sys),
      .rst_n              (rst_n),
      .tick_in            (tick_if.sink),
      .cfg                (cfg_if.dst),
      .pri_time           (pri_time),
      .pri_valid          (pri_valid),
      .lost_ref           (lost_ref),
      .sys_lost           (sys_lost),
      .sys_faults         (sys_faults),
      .failover_req_other (failover_req_other),
      .excursion_tgl      (excursion_tgl),
      .manual_to_secondary(manual_to_secondary),
      .manual_to_primary  (manual_to_primary),
      .tb_time            (tb_time),
      .tb_valid           (tb_valid),
      .tb_status          (tb_status),
      .src_time           (src_time),
      .src_stale          (src_stale),
      .on_secondary       (on_secondary),
      .span               (span),
      .reload_req         (reload_req),
      .xc_restart_tgl     (xc_restart_tgl),
      .monotonic_fault    (monotonic_fault),
      .both_bad           (both_bad),
      .lockstep_mismatch  (lockstep_mismatch)
  );

  cfg_t cfg;
  initial begin
    cfg = cfg_reset();
    cfg.fo_lockout = 16'd4;
    cfg_if.active = cfg;
    cfg_if.load = 1'b0;
  end

  time_t latency_wide;
  inc_t  inc;
  time_t slew_step;
  assign latency_wide = time_t'(cfg_if.active.xc_latency) << (FRAC_W - OFFSET_FRAC_W);
  assign inc = cfg_if.active.pri_inc;
  assign slew_step = (time_t'(inc) * time_t'(cfg_if.active.slew_rate)) >> SLEW_RATE_SHIFT;

  // Secondary timer model on clk_ref
  // The bridge returns the count to zero with an empty bundle in a clk_ref reset
  // The clk_ref reset level, read at the edges of both clocks, so it changes nonblocking
  logic         ref_in_reset = 1'b0;
  longint       ref_k = 0;
  logic         sec_seeded = 1'b1;
  time_t        sec_base = time_t'(64'd1_000_000) * NS;
  longint       sec_base_k = 0;
  time_t        corr_total = '0;
  longint       corr_from_k = -1;
  time_t        corr_amount = '0;
  // a second correction, flagged in the bundle of tick corr_next_from_k - 1
  longint       corr_next_from_k = -1;
  time_t        corr_next_amount = '0;
  // parity of the corrections taken and the hold_corr of the newest one, kept in every bundle
  logic         sec_hold_gen = 1'b0;
  logic  [31:0] sec_hold_corr = '0;
  // Bundle inputs, read at clk_ref edges. Code timed by clk_sys changes them nonblocking,
  // because a clk_sys edge can fall in the time step of a clk_ref edge.
  logic         fo_req_drv = 1'b0;
  logic         sys_reload_drv = 1'b0;
  logic         slot_seen = 1'b0;
  tick_bundle_t bundle_ref = '0;
  tick_num_t    gray_ref = '0;

  // clk_ref's lost clk_sys check, as stimulus. The activity code counts clk_sys cycles
  // and crosses into clk_ref through two stages. Two equal consecutive samples declare
  // clk_sys lost until the code moves again, and an episode of two or more still samples
  // puts sys_reload into the bundles of the next 4 ticks. The declaration crosses back
  // through two clk_sys stages, which hold their value while clk_sys is stopped.
  bit                    lost_model = 1'b0;
  logic [ACT_CODE_W-1:0] act_code = '0;
  logic [ACT_CODE_W-1:0] act_meta = '0;
  logic [ACT_CODE_W-1:0] act_sync = '0;
  logic [ACT_CODE_W-1:0] act_prev = '0;
  logic                  lost_level = 1'b0;
  logic                  lost_long = 1'b0;
  int                    lost_reload_left = 0;
  int                    still_samples = 0;
  logic                  lost_meta = 1'b0;
  logic                  lost_sync = 1'b0;

  always @(posedge clk_sys) begin
    act_code  <= act_code + 1'b1;
    lost_meta <= lost_level;
    lost_sync <= lost_meta;
  end

  always @(posedge clk_ref) begin
    bit still;
    still = lost_model && act_sync == act_prev;
    act_meta <= act_code;
    act_sync <= act_meta;
    act_prev <= act_sync;
    lost_level <= still;
    if (still) still_samples++;
    if (!lost_level) lost_long <= 1'b0;
    else if (still) lost_long <= 1'b1;
    if (lost_long && lost_level && !still) lost_reload_left <= 4;
    else if (lost_reload_left > 0) lost_reload_left <= lost_reload_left - 1;
  end

  assign sys_lost = lost_sync;

  function automatic time_t sec_at(longint k);
    time_t value;
    value = sec_base + time_t'(k - sec_base_k) * TICK_STEP + corr_total;
    if (corr_from_k >= 0 && k >= corr_from_k) value = value + corr_amount;
    if (corr_next_from_k >= 0 && k >= corr_next_from_k) value = value + corr_next_amount;
    return value;
  endfunction

  function automatic tick_num_t to_gray(tick_num_t v);
    return v ^ (v >> 1);
  endfunction

  function automatic tick_num_t from_gray(tick_num_t g);
    tick_num_t v;
    v[7] = g[7];
    for (int i = 6; i >= 0; i--) v[i] = v[i+1] ^ g[i];
    return v;
  endfunction

  always @(posedge clk_ref) begin
    if (ref_in_reset) begin
      ref_k      <= 0;
      gray_ref   <= '0;
      bundle_ref <= '0;
      sec_hold_gen = 1'b0;
      sec_hold_corr = '0;
    end else begin
      tick_bundle_t b;
      b = '0;
      b.valid = sec_seeded;
      b.slot = ((ref_k + 1) % 1024) == 0;
      b.sec_time = sec_at(ref_k + 1);
      b.sec_next = sec_at(ref_k + 2);
      b.failover_req = fo_req_drv;
      b.sys_reload = sys_reload_drv || lost_reload_left > 0;
      if (corr_from_k >= 0 && (ref_k + 2) == corr_from_k) begin
        b.hold_corr_valid = 1'b1;
        sec_hold_corr = 32'(corr_amount >> (FRAC_W - OFFSET_FRAC_W));
      end
      if (corr_next_from_k >= 0 && (ref_k + 2) == corr_next_from_k) begin
        b.hold_corr_valid = 1'b1;
        sec_hold_corr = 32'(corr_next_amount >> (FRAC_W - OFFSET_FRAC_W));
      end
      sec_hold_gen = sec_hold_gen ^ b.hold_corr_valid;
      b.hold_gen = sec_hold_gen;
      b.hold_corr = sec_hold_corr;
      bundle_ref <= b;
      gray_ref <= to_gray(tick_num_t'(ref_k + 1));
      ref_k <= ref_k + 1;
    end
  end

  // Tick crossing model: two flops, change detect, sample of the held bundle. A correction
  // is flagged with a tick whose bundle is valid and shows a new parity. The first sample
  // after the reset and bundles without valid only record the parity.
  tick_num_t gray_meta = '0;
  tick_num_t gray_sync = '0;
  logic      hold_gen_seen = 1'b0;
  logic      hold_gen_known = 1'b0;

  always @(posedge clk_sys) begin
    cycle <= cycle + 1;
    gray_meta <= gray_ref;
    gray_sync <= gray_meta;
    tick_if.tick <= 1'b0;
    tick_if.skipped <= 1'b0;
    tick_if.hold_corr_new <= 1'b0;
    if (!rst_n) begin
      // the tick bridge resets with clk_sys, so its first tick after a reset is a jump
      tick_if.tick_num <= '0;
      tick_if.bundle   <= '0;
      hold_gen_known   <= 1'b0;
    end else if (from_gray(gray_sync) != tick_if.tick_num) begin
      tick_if.tick <= 1'b1;
      tick_if.skipped <= from_gray(gray_sync) != tick_num_t'(tick_if.tick_num + 1'b1);
      tick_if.tick_num <= from_gray(gray_sync);
      tick_if.bundle <= bundle_ref;
      tick_if.hold_corr_new <= hold_gen_known && bundle_ref.valid &&
          bundle_ref.hold_gen != hold_gen_seen;
      hold_gen_seen <= bundle_ref.hold_gen;
      hold_gen_known <= 1'b1;
    end
    tick_if.ref_in_reset <= ref_in_reset;
  end

  // Ref cycle count, which runs on through clk_ref resets, and its crossing. A move by
  // other than one step between two clk_sys cycles is a stall.
  int ref_cycles = 0;
  int cycles_meta = 0;
  int cycles_sync = 0;
  int cycles_last = 0;
  bit cycles_armed = 1'b0;

  always @(posedge clk_ref) ref_cycles <= (ref_cycles + 1) % CYCLE_MOD;

  always @(posedge clk_sys) begin
    cycles_meta <= ref_cycles;
    cycles_sync <= cycles_meta;
    cycles_last <= cycles_sync;
    if (!rst_n) begin
      cycles_armed <= 1'b0;
      tick_if.stall <= 1'b0;
    end else begin
      if (cycles_sync == (cycles_last + 1) % CYCLE_MOD) cycles_armed <= 1'b1;
      tick_if.stall <= cycles_armed && cycles_sync != cycles_last &&
          cycles_sync != (cycles_last + 1) % CYCLE_MOD;
    end
  end

  initial begin
    tick_if.stall = 1'b0;
    tick_if.tick = 1'b0;
    tick_if.skipped = 1'b0;
    tick_if.hold_corr_new = 1'b0;
    tick_if.tick_num = '0;
    tick_if.bundle = '0;
    tick_if.ref_in_reset = 1'b0;
    tick_if.net_state_kept = NET_OFF;
    tick_if.sec_distrusted_kept = 1'b0;
    tick_if.pri_blamed_kept = 1'b0;
  end

  // Primary timer model: increment plus a drift, reload from the bundle at reload_req and
  // from the first valid bundle after a sys reset. With pri_late_first set, the first load
  // after a sys reset waits for the tick of the interpolator's first load (as after bundles
  // that carry op_apply), and the primary shows zero and is not valid until the fourth
  // cycle after that load.
  longint pri_drift = 0;
  time_t  pri_jump = '0;
  int     pri_invalid_cycles = 0;
  logic   pri_loaded = 1'b0;
  time_t  pri_model = time_t'(64'd1_000_000) * NS;
  bit     pri_late_first = 1'b0;
  int     pri_hidden_cycles = 0;

  always @(posedge clk_sys) begin
    if (!rst_n) begin
      pri_loaded <= 1'b0;
      pri_model  <= pri_model + time_t'(inc);
    end else if (reload_req || (tick_if.tick && tick_if.bundle.valid && !pri_loaded &&
                                (!pri_late_first || interp_loads_now()))) begin
      pri_model  <= tick_if.bundle.sec_time + latency_wide + time_t'(inc);
      pri_loaded <= 1'b1;
      if (reload_req || (pri_late_first && !pri_loaded)) pri_invalid_cycles <= 3;
      if (pri_late_first && !pri_loaded) pri_hidden_cycles <= 3;
    end else begin
      pri_model <= pri_model + time_t'(inc) + time_t'(pri_drift) + pri_jump;
      pri_jump = '0;
      if (pri_invalid_cycles > 0) pri_invalid_cycles <= pri_invalid_cycles - 1;
      if (pri_hidden_cycles > 0) pri_hidden_cycles <= pri_hidden_cycles - 1;
    end
  end

  assign pri_time  = (pri_late_first && (!pri_loaded || pri_hidden_cycles > 0)) ? '0 : pri_model;
  assign pri_valid = pri_loaded && pri_invalid_cycles == 0;

  // Interpolator model: min(base + latency + n increments, next + latency) from the cycle
  // after the tick. A tick loads only if its value is the previous tick's next value and
  // that tick came at least five cycles earlier. If the whole nanoseconds of next minus
  // time, less one, do not cover four increments, or the tick brings a holdover correction,
  // the value stays at the base for the first four cycles.
  typedef struct {
    longint unsigned at;
    time_t base;
    time_t clamp;
    bit hold_early;
  } load_t;

  load_t           loads                     [$];
  time_t           pending_corr = '0;
  logic            pending_corr_valid = 1'b0;

  time_t           prev_next = '0;
  logic            prev_next_valid = 1'b0;
  longint unsigned prev_tick_at = 0;
  int              skipped_loads = 0;

  always @(posedge clk_sys) begin
    if (!rst_n) begin
      prev_next_valid <= 1'b0;
      loads.delete();
    end else if (tick_if.tick) begin
      prev_next <= tick_if.bundle.sec_next;
      prev_next_valid <= tick_if.bundle.valid;
      prev_tick_at <= cycle;
    end
    if (rst_n && tick_if.tick && tick_if.bundle.valid && !(prev_next_valid &&
        tick_if.bundle.sec_time == prev_next && cycle - prev_tick_at >= NEXT_READY_CYCLES)) begin
      skipped_loads++;
    end
    if (rst_n && tick_if.tick && tick_if.bundle.valid && prev_next_valid &&
        tick_if.bundle.sec_time == prev_next && cycle - prev_tick_at >= NEXT_READY_CYCLES) begin
      load_t l;
      l.at = cycle;
      l.base = tick_if.bundle.sec_time + latency_wide;
      l.clamp = tick_if.bundle.sec_next + latency_wide;
      if (tick_if.bundle.hold_corr_valid) begin
        l.clamp = l.clamp - (time_t'(signed'(tick_if.bundle.hold_corr)) << (FRAC_W - OFFSET_FRAC_W));
      end
      begin
        longint unsigned whole_ns;
        longint unsigned four_inc_ns;
        whole_ns = longint'(tick_if.bundle.sec_next[39:32] - tick_if.bundle.sec_time[39:32]);
        four_inc_ns = (4 * longint'(inc) + (longint'(1) << FRAC_W) - 1) >> FRAC_W;
        l.hold_early = tick_if.bundle.hold_corr_valid || whole_ns <= four_inc_ns;
      end
      loads.push_back(l);
    end
  end

  function automatic bit interp_loads_now();
    return tick_if.tick && tick_if.bundle.valid && prev_next_valid &&
        tick_if.bundle.sec_time == prev_next && cycle - prev_tick_at >= NEXT_READY_CYCLES;
  endfunction

  function automatic bit interp_model(input longint unsigned c, output time_t value);
    int idx;
    idx = -1;
    foreach (loads[i]) if (loads[i].at + LOAD_CYCLES <= c) idx = i;
    if (idx < 0) return 1'b0;
    value = loads[idx].base + time_t'(c - loads[idx].at) * time_t'(inc);
    if (value > loads[idx].clamp) value = loads[idx].clamp;
    if (loads[idx].hold_early && c - loads[idx].at <= EARLY_CYCLES) value = loads[idx].base;
    return 1'b1;
  endfunction

  // History of both sources for the output check
  time_t pri_hist  [HIST];
  time_t int_hist  [HIST];
  bit    int_known [HIST];
  logic  tick_hist [HIST];

  always @(posedge clk_sys) begin
    time_t v;
    bit known;
    known = interp_model(cycle, v);
    pri_hist[cycle%HIST]  <= pri_model;
    int_hist[cycle%HIST]  <= v;
    int_known[cycle%HIST] <= known;
    while (loads.size() > 4 && loads[1].at + LOAD_CYCLES + 2 < cycle) void'(loads.pop_front());
  end

  // Reload and primary validity model. The primary is reloaded on the first tick of a
  // sys_reload episode, or on a skipped tick with sys_reload. A skipped tick makes the
  // output invalid until the next reload is done, or until eight more ticks without
  // sys_reload have been observed. A stall seen while clk_ref is in reset, or before the
  // first tick after it, makes it invalid until the primary has been reloaded at the first
  // tick with a valid secondary. A stall seen otherwise counts as a skipped tick.
  logic            rule_last_reload = 1'b0;
  bit              rule_wait_seed = 1'b0;
  bit              rule_ref_restart = 1'b0;
  int              seed_reloads = 0;
  int              stalls_seen = 0;
  bit              rule_wait_episode = 1'b0;
  bit              rule_wait_reload = 1'b0;
  int              rule_quiet_ticks = 0;
  longint          rule_reload_at = -100;
  longint unsigned rule_since_reset = 0;
  bit              rule_valid_hist          [HIST];
  bit              rule_stale_hist          [HIST];
  bit              rule_known_hist          [HIST];
  int              rule_reloads = 0;
  int              dut_reloads = 0;
  int              skipped_ticks = 0;
  int              stale_flag_high = 0;
  int              stale_flag_low = 0;

  always @(posedge clk_sys) begin
    bit first;
    bit seed_first;
    bit busy;
    bit stale;
    bit restarting;
    bit skipped;
    bit idle;
    if (!rst_n) begin
      rule_last_reload = 1'b0;
      rule_wait_seed = 1'b0;
      rule_ref_restart = 1'b0;
      rule_wait_episode = 1'b0;
      rule_wait_reload = 1'b0;
      rule_since_reset <= 0;
      rule_known_hist[cycle%HIST] = 1'b0;
    end else begin
      restarting = tick_if.ref_in_reset || rule_ref_restart;
      skipped = tick_if.skipped && !(restarting && tick_if.tick_num == 0);
      seed_first = tick_if.tick && rule_wait_seed && tick_if.bundle.valid;
      first = (tick_if.tick && tick_if.bundle.sys_reload && (!rule_last_reload || skipped)) ||
          seed_first;
      busy = (longint'(cycle) > rule_reload_at && longint'(cycle) <= rule_reload_at + longint'(RELOAD_SETTLE)) ||
          !pri_valid;
      idle = !rule_wait_seed && !rule_wait_episode && !rule_wait_reload;
      stale = (tick_if.tick && skipped) || tick_if.stall || rule_wait_seed || rule_wait_episode ||
          (rule_wait_reload && busy);
      rule_valid_hist[cycle%HIST] = !stale && !busy;
      rule_stale_hist[cycle%HIST] = stale;
      rule_known_hist[cycle%HIST] = rule_since_reset > 2;

      // Snapshot flag of a stale source. Before the interpolator's first load a switch to the
      // secondary may also hold it, so we check it clear only after that load.
      if (rule_since_reset > 2) begin
        time_t unused_value;
        if (stale) begin
          check(src_stale, "src_stale low while the source is stale");
          stale_flag_high++;
        end else if (interp_model(cycle, unused_value)) begin
          check(!src_stale, "src_stale high while the source is fresh");
          stale_flag_low++;
        end
      end
      // nonblocking, because the tb_valid check below reads it at the same edge
      rule_since_reset <= rule_since_reset + 1;

      // reload requests from sys_reload ticks, against the rule
      if (tick_if.tick && tick_if.bundle.sys_reload) begin
        check(reload_req == first, $sformatf(
              "reload_req %b on a sys_reload tick, rule says %b", reload_req, first));
      end
      if (!tick_if.tick) check(!reload_req, "reload_req outside a tick");
      if (seed_first) begin
        check(reload_req, "reload at the first tick with a valid secondary after the stall");
        if (reload_req) seed_reloads++;
      end
      if (first) rule_reloads++;
      if (reload_req && tick_if.tick && tick_if.bundle.sys_reload) dut_reloads++;
      if (tick_if.tick && tick_if.skipped) skipped_ticks++;
      if (tick_if.stall) stalls_seen++;

      // state for the next cycle
      if (tick_if.stall && restarting) begin
        rule_wait_seed    = 1'b1;
        rule_wait_episode = 1'b0;
        rule_wait_reload  = 1'b0;
      end else if (first) begin
        rule_wait_reload  = rule_wait_seed || rule_wait_episode || skipped || rule_wait_reload;
        rule_wait_seed    = 1'b0;
        rule_wait_episode = 1'b0;
        rule_reload_at    = longint'(cycle);
      end else if ((tick_if.tick && skipped && !rule_wait_seed) || (tick_if.stall && idle)) begin
        rule_wait_episode = 1'b1;
        rule_wait_reload  = 1'b0;
        rule_quiet_ticks  = 0;
      end else begin
        if (rule_wait_episode && tick_if.tick && !tick_if.bundle.sys_reload) begin
          rule_quiet_ticks++;
          if (rule_quiet_ticks == STALE_TICKS) rule_wait_episode = 1'b0;
        end
        if (rule_wait_reload && !busy) rule_wait_reload = 1'b0;
      end
      if (tick_if.tick) rule_last_reload = tick_if.bundle.sys_reload;
      if (tick_if.ref_in_reset) rule_ref_restart = 1'b1;
      else if (tick_if.tick) rule_ref_restart = 1'b0;
    end
  end

  // Model of the vote levels as the controller must see them. While clk_ref is lost or in
  // reset, and for 2^(W-10) + 2 observed slot ticks with a valid bundle after it returns,
  // the levels and the request of the first outage cycle are kept, together with those of a
  // hold still running when the outage began. From these the model
  // expects both_bad, and checks that the select never moves onto a distrusted
  // secondary, that no re-phase happens while it is distrusted, and that a distrusted
  // secondary with a sound primary is left within FALL_BACK_LIMIT cycles.
  localparam int unsigned FALL_BACK_LIMIT = 8;

  bit     bad_hist         [HIST];
  bit     m_down_prev = 1'b0;
  bit     m_held_distrust = 1'b0;
  bit     m_held_blame = 1'b0;
  bit     m_held_request = 1'b0;
  int     m_hold_left = 0;
  bit     m_distrusted = 1'b0;
  bit     m_blamed = 1'b0;
  bit     m_request = 1'b0;
  bit     m_sys_failover = 1'b0;
  bit     m_prev_distrusted = 1'b0;
  bit     m_prev_on_secondary = 1'b0;
  logic   m_prev_restart = 1'b0;
  int     m_fall_wait = 0;
  int     bad_cycles = 0;
  int     fall_backs = 0;
  int     mismatch_cycles = 0;

  function automatic int hold_slots_of(logic [4:0] slow_win);
    int w;
    w = int'(slow_win);
    if (w < 10 || w > 16) w = 16;
    return (1 << (w - 10)) + 2;
  endfunction

  always @(posedge clk_sys) begin
    bit ref_down;
    bit active;
    bit expected_bad;
    fault_vec_t mask;
    ref_down = lost_ref || tick_if.ref_in_reset;
    for (int i = 0; i < FAULT_N; i++) begin
      mask[i] = SYS_FAULT_MASK[i] && cfg_if.active.fault[i].enable &&
          cfg_if.active.fault[i].react.failover;
    end
    if (!rst_n) begin
      m_down_prev = 1'b0;
      m_held_distrust = 1'b0;
      m_held_blame = 1'b0;
      m_held_request = 1'b0;
      m_hold_left = 0;
      m_prev_distrusted = 1'b0;
      m_fall_wait = 0;
      m_sys_failover <= 1'b0;
      bad_hist[cycle%HIST] = 1'b0;
    end else begin
      // an outage inside the hold of the last one keeps what that hold stood for
      if (ref_down && !m_down_prev) begin
        m_held_distrust = tick_if.sec_distrusted_kept || (m_hold_left > 0 && m_held_distrust);
        m_held_blame    = tick_if.pri_blamed_kept || (m_hold_left > 0 && m_held_blame);
        m_held_request  = tick_if.bundle.failover_req || (m_hold_left > 0 && m_held_request);
      end
      active = ref_down || m_hold_left > 0;
      m_distrusted = tick_if.sec_distrusted_kept || (active && m_held_distrust);
      m_blamed = tick_if.pri_blamed_kept || (active && m_held_blame);
      m_request = (tick_if.bundle.failover_req && !ref_down) || (active && m_held_request) ||
          m_sys_failover;
      expected_bad = on_secondary ? (m_distrusted && m_blamed) : (m_distrusted && m_request);
      bad_hist[cycle%HIST] = expected_bad && !on_secondary;
      if (!on_secondary) begin
        check(both_bad == expected_bad, $sformatf(
              "both_bad %b on the primary, model says %b", both_bad, expected_bad));
      end else if (expected_bad) begin
        check(both_bad, "both_bad low on the secondary with both sources distrusted");
      end
      if (expected_bad) bad_cycles++;

      // rules against the cycle before
      if (m_prev_distrusted && !m_prev_on_secondary) begin
        check(!on_secondary, "select moved to a distrusted secondary");
      end
      if (xc_restart_tgl != m_prev_restart) begin
        check(!m_prev_distrusted, "re-phase from a distrusted secondary");
      end
      if (on_secondary && m_distrusted && !m_blamed) begin
        m_fall_wait++;
        check(m_fall_wait <= FALL_BACK_LIMIT, "no fall back from a distrusted secondary");
      end else begin
        if (m_fall_wait > 0 && !on_secondary) fall_backs++;
        m_fall_wait = 0;
      end
      if (lockstep_mismatch) mismatch_cycles++;

      if (ref_down) m_hold_left = hold_slots_of(cfg_if.active.det_slow_win);
      else if (tick_if.tick && tick_if.bundle.valid && tick_if.bundle.slot && m_hold_left > 0)
        m_hold_left--;
      m_down_prev = ref_down;
      m_prev_distrusted = m_distrusted;
      m_sys_failover <= |(sys_faults & mask);
    end
    m_prev_on_secondary = on_secondary;
    m_prev_restart = xc_restart_tgl;
  end

  // tb_valid against the model: exact on the primary, and low whenever the time is stale.
  // A stall also holds tb_valid low in its own cycle and the RESTART_HOLD cycles after it.
  int stale_outputs = 0;
  int restart_left = 0;

  always @(posedge clk_sys) begin
    int back;
    bit held;
    back = (cycle + HIST - OUT_LATENCY) % HIST;
    if (!rst_n) restart_left = 0;
    else if (tick_if.stall) restart_left = RESTART_HOLD + 1;
    held = restart_left > 0;
    if (restart_left > 0) restart_left--;
    if (rst_n && held) check(!tb_valid, "tb_valid high in the hold after a stall");
    if (rst_n && sys_lost) check(!tb_valid, "tb_valid high while clk_sys is declared lost");
    if (rst_n && rule_since_reset > OUT_LATENCY + 2 && rule_known_hist[back]) begin
      if (!tb_status.on_secondary) begin
        check(tb_valid == (rule_valid_hist[back] && !bad_hist[back] && !held && !sys_lost),
              $sformatf("tb_valid %b on the primary, model says %b", tb_valid,
                        rule_valid_hist[back] && !bad_hist[back] && !held && !sys_lost));
      end
      if (bad_hist[back]) check(!tb_valid, "tb_valid high with both sources distrusted");
      if (rule_stale_hist[back]) begin
        check(!tb_valid, "tb_valid high while the time is stale");
        stale_outputs++;
      end
    end
  end

  // Span flag at each snapshot tick: set if the clk_sys reset ended, clk_ref went down or
  // the primary was reloaded since the previous snapshot. A re-phase reloads the primary
  // too but sets no span. We tell it by the restart toggle one cycle later, so the model
  // takes a reload, and checks a snapshot, in the cycle after it. A snapshot tick at which
  // clk_ref goes down is not checked.
  bit   span_pending = 1'b1;
  logic ref_down_prev = 1'b0;
  logic reload_prev = 1'b0;
  logic restart_prev = 1'b0;
  bit   snap_prev = 1'b0;
  bit   snap_span = 1'b0;
  bit   snap_pending = 1'b0;
  int   span_checks = 0;
  int   rephase_count = 0;
  int   rephase_snap_checks = 0;

  always @(posedge clk_sys) begin
    bit ref_down_now;
    bit down_now;
    bit rephase_done;
    bit reload_done;
    ref_down_now = lost_ref || tick_if.ref_in_reset;
    down_now = ref_down_now && !ref_down_prev;
    rephase_done = reload_prev && (xc_restart_tgl != restart_prev);
    reload_done = reload_prev && !rephase_done;
    if (!rst_n) begin
      span_pending = 1'b1;
      snap_prev = 1'b0;
    end else begin
      if (rephase_done) rephase_count++;
      if (snap_prev) begin
        check(snap_span == (snap_pending || reload_done), $sformatf(
              "span %b at a snapshot tick, model %b (reload %b, re-phase %b)", snap_span,
              snap_pending || reload_done, reload_done, rephase_done));
        span_checks++;
        if (rephase_done) rephase_snap_checks++;
      end
      if (reload_done) span_pending = 1'b1;
      snap_prev = 1'b0;
      if (tick_if.tick && tick_if.tick_num[3:0] == 0) begin
        snap_prev    = !down_now;
        snap_span    = span;
        snap_pending = span_pending;
        span_pending = down_now;
      end else if (down_now) begin
        span_pending = 1'b1;
      end
    end
    ref_down_prev = rst_n && ref_down_now;
    reload_prev = rst_n && reload_req;
    restart_prev = xc_restart_tgl;
  end

  // A full step of the interpolator advances it by at least one increment. The load that
  // takes up a holdover correction also moves it by the correction, which the output offset
  // absorbs, so that amount is taken out first.
  time_t int_prev_value;
  bit    int_prev_ok = 1'b0;

  always @(posedge clk_sys) begin
    if (rst_n && int_prev_ok && dut.int_full) begin
      time_t advance;
      advance = dut.int_time - int_prev_value;
      if (dut.int_corr_apply) advance = advance - corr_amount - corr_next_amount;
      check(!advance[TIME_W-1] && advance >= time_t'(inc), $sformatf(
            "interpolator full step from %h to %h", int_prev_value, dut.int_time));
    end
    int_prev_value = dut.int_time;
    int_prev_ok = rst_n;
  end

  // Per-cycle checks
  bit    interp_check_en = 1'b1;
  bit    decay_check_en = 1'b1;
  bit    latency_moving = 1'b0;
  int    event_quiet = 0;
  time_t prev_out = '0;
  logic  prev_run = 1'b0;
  logic  prev_valid = 1'b0;
  int    guard_holds = 0;
  int    switch_edge_checks = 0;
  bit    after_switch = 1'b0;
  bit    gap_clipped = 1'b0;
  time_t offset_now;
  bit    offset_known = 1'b0;
  time_t offset_prev;
  bit    offset_prev_known = 1'b0;
  logic  prev_on_secondary = 1'b0;
  int    decay_cycles = 0;
  int    status_checks = 0;
  int    status_switch_checks = 0;
  int    hold_cycles = 0;
  int    forward_steps = 0;
  int    mono_faults = 0;
  time_t max_step_dev = '0;
  time_t prev_int = '0;
  bit    prev_int_ok = 1'b0;

  function automatic time_t abs_t(time_t v);
    return v[TIME_W-1] ? -v : v;
  endfunction

  // Advance of one source into the history slot `back`
  function automatic time_t advance_of(bit secondary, int back);
    int earlier;
    earlier = (back + HIST - 1) % HIST;
    if (secondary) return int_hist[back] - int_hist[earlier];
    return pri_hist[back] - pri_hist[earlier];
  endfunction

  always @(posedge clk_sys) begin
    if (rst_n) begin
      time_t model_int;
      bit known;
      int back;
      time_t source;
      time_t source_prev;
      // interpolator against the model
      known = interp_model(cycle, model_int);
      if (interp_check_en && known && dut.int_loaded) begin
        check(dut.int_time == model_int, $sformatf(
              "interpolator %h, model %h", dut.int_time, model_int));
      end
      if (known && prev_int_ok && dut.int_loaded) begin
        if (dut.int_time - prev_int < time_t'(inc)) hold_cycles++;
        else if (dut.int_time - prev_int > time_t'(inc)) forward_steps++;
      end
      prev_int = dut.int_time;
      prev_int_ok = known && dut.int_loaded;

      // output never decreases, valid or not
      if (prev_run) begin
        check(tb_time >= prev_out, $sformatf("output decreased %h -> %h", prev_out, tb_time));
      end
      prev_out   <= tb_time;
      prev_run   <= 1'b1;
      prev_valid <= tb_valid;
      if (monotonic_fault) mono_faults++;
      if (tb_status.guard_hold) guard_holds++;

      // offset = output minus the modelled source of the same time
      back = (cycle - OUT_LATENCY) % HIST;
      source = tb_status.on_secondary ? int_hist[back] : pri_hist[back];
      source_prev = tb_status.on_secondary ? int_hist[(back+HIST-1)%HIST] : pri_hist[(back+HIST-1)%HIST];
      offset_known = tb_valid && !tb_status.guard_hold &&
          (!tb_status.on_secondary || int_known[back]) && cycle > 2 * HIST && !latency_moving;
      offset_now = tb_time - source;
      if (tb_status.on_secondary != prev_on_secondary || !tb_valid || tb_status.guard_hold)
        event_quiet = 6;

      // the switch cycle keeps to the old source, the cycle after it follows the new one
      if (prev_run && prev_valid && tb_valid && tb_status.on_secondary != prev_on_secondary &&
          !gap_clipped) begin
        check(tb_time - prev_out == advance_of(!tb_status.on_secondary, back), $sformatf(
              "switch cycle advanced %0d, the old source %0d",
              tb_time - prev_out,
              advance_of(
                  !tb_status.on_secondary, back
              )
              ));
        switch_edge_checks++;
        after_switch = 1'b1;
      end else if (after_switch) begin
        if (tb_valid && !tb_status.guard_hold && (!tb_status.on_secondary || int_known[back])) begin
          check(tb_time - prev_out == advance_of(tb_status.on_secondary, back), $sformatf(
                "cycle after the switch advanced %0d, the new source %0d",
                tb_time - prev_out,
                advance_of(
                    tb_status.on_secondary, back
                )
                ));
          switch_edge_checks++;
        end
        after_switch = 1'b0;
      end

      // on_secondary and decaying describe the output of this same cycle
      if (offset_known && !tb_status.guard_hold) begin
        check(tb_status.decaying == (offset_now != '0), $sformatf(
              "decaying %b with the output offset %h (on_secondary %b)",
              tb_status.decaying,
              offset_now,
              tb_status.on_secondary
              ));
        status_checks++;
        if (tb_status.on_secondary != prev_on_secondary) status_switch_checks++;
      end
      if (decay_check_en && offset_known && offset_prev_known && event_quiet == 0) begin
        time_t change;
        change = abs_t(offset_prev) - abs_t(offset_now);
        check(abs_t(offset_now) <= abs_t(offset_prev), "offset magnitude grew");
        check(change <= slew_step, $sformatf(
              "offset decayed by %0d, more than the step %0d", change, slew_step));
        if (change > slew_step && errors < 4)
          $display(
              "  off %h -> %h src %h prev %h out %h sec %b low %h",
              offset_prev,
              offset_now,
              source,
              source_prev,
              tb_time,
              tb_status.on_secondary,
              dut.u_out.low_q
          );
        if (change != 0) begin
          decay_cycles++;
          check(source - source_prev >= time_t'(inc),
                "offset decayed while the source advanced less than an increment");
          check(offset_now == 0 || offset_now[TIME_W-1] == offset_prev[TIME_W-1],
                "offset changed sign");
        end
      end
      if (event_quiet > 0) event_quiet--;
      offset_prev <= offset_now;
      offset_prev_known <= offset_known;
      prev_on_secondary <= tb_status.on_secondary;
    end else begin
      prev_run <= 1'b0;
    end
  end

  // Watchdog
  always @(posedge clk_sys) begin
    if (cycle > watchdog_cycles) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog");
    end
  end

  // Helpers
  task automatic wait_sys(int n);
    repeat (n) @(posedge clk_sys);
  endtask

  task automatic wait_ticks(int n);
    repeat (n) begin
      @(posedge clk_sys);
      while (!tick_if.tick) @(posedge clk_sys);
    end
  endtask

  task automatic wait_slot();
    @(posedge clk_sys);
    while (!(tick_if.tick && tick_if.bundle.slot)) @(posedge clk_sys);
  endtask

  task automatic reset_dut();
    @(negedge clk_sys);
    rst_n = 1'b0;
    fo_req_drv <= 1'b0;
    failover_req_other = 1'b0;
    sys_faults = '0;
    tick_if.sec_distrusted_kept = 1'b0;
    tick_if.pri_blamed_kept = 1'b0;
    pri_drift = 0;
    // past two clk_ref edges, so no bundle from before the reset carries an old request
    wait_sys(4);
    repeat (2) @(posedge clk_ref);
    @(negedge clk_sys);
    rst_n = 1'b1;
    wait_ticks(4);
  endtask

  function automatic real ns_of(time_t v);
    if (v[TIME_W-1]) return -(real'(-v) / real'(NS));
    return real'(v) / real'(NS);
  endfunction

  // A correction that has been taken up becomes part of the secondary's base
  task automatic corr_fold();
    corr_total       = corr_total + corr_amount + corr_next_amount;
    corr_from_k      = -1;
    corr_amount      = '0;
    corr_next_from_k = -1;
    corr_next_amount = '0;
    wait_ticks(10);
    decay_check_en = 1'b1;
  endtask

  // One-cycle manual switch request, driven from a falling edge so that exactly one
  // rising edge samples it
  task automatic manual_switch(input bit to_secondary);
    @(negedge clk_sys);
    manual_to_secondary = to_secondary;
    manual_to_primary   = !to_secondary;
    @(negedge clk_sys);
    manual_to_secondary = 1'b0;
    manual_to_primary   = 1'b0;
  endtask

  // Failover requests of clk_ref and of the other causes, changed between clk_sys edges
  task automatic set_requests(input bit band, input bit other);
    @(negedge clk_sys);
    fo_req_drv <= band;
    failover_req_other = other;
  endtask

  // Drift the primary by the given ns, at 0.5 % of the increment
  task automatic drift_primary(longint ns_signed);
    longint per_cycle;
    longint cycles;
    per_cycle = longint'(inc / 200);
    cycles = (ns_signed < 0 ? -ns_signed : ns_signed) * (longint'(1) << FRAC_W) / per_cycle;
    pri_drift = ns_signed < 0 ? -per_cycle : per_cycle;
    wait_sys(int'(cycles));
    pri_drift = 0;
  endtask

  // Switch measurement: cycles from a start cycle to on_secondary, and the output step
  task automatic measure_switch(input longint unsigned start, input bit to_secondary,
                                output int latency, output real discontinuity);
    time_t last;
    real   worst;
    last = tb_time;
    while (tb_status.on_secondary != to_secondary) begin
      last = tb_time;
      @(posedge clk_sys);
      #1ps;
    end
    latency = int'(cycle - start);
    worst   = 0.0;
    for (int i = 0; i < 4; i++) begin
      real dev;
      dev = ns_of(tb_time - last) - ns_of(time_t'(inc));
      if (dev < 0) dev = -dev;
      if (dev > worst) worst = dev;
      last = tb_time;
      @(posedge clk_sys);
      #1ps;
    end
    discontinuity = worst;
  endtask

  task automatic wait_decay_done(int limit_cycles);
    int n;
    n = 0;
    while (tb_status.decaying && n < limit_cycles) begin
      @(posedge clk_sys);
      n++;
    end
    check(!tb_status.decaying, "offset did not decay to zero in time");
  endtask

  // Scenarios
  task automatic run_interp();
    // on primary, then on the secondary by a manual switch
    wait_ticks(3000);
    manual_switch(1'b1);
    wait_ticks(3000);
    check(tb_status.on_secondary, "manual switch to the secondary");
    $display("interpolator: sys period %0.1f ps, %0d clamped cycles, %0d forward steps",
             sys_period * 1000.0, hold_cycles, forward_steps);
    if (sys_period < SYS_PERIOD_NS)
      check(hold_cycles > 1000, "clk_sys fast: interpolator held at the clamp");
    else check(forward_steps > 1000, "clk_sys slow: interpolator stepped forward at the load");
  endtask

  task automatic run_switch();
    int latency;
    real disc;
    longint unsigned start;

    // ref-side request with the primary 300 ns ahead
    drift_primary(300);
    @(posedge clk_sys);
    while (!(tick_if.tick)) @(posedge clk_sys);
    #1ps;
    fo_req_drv <= 1'b1;
    failover_req_other = 1'b1;
    @(posedge clk_sys);
    while (!(tick_if.tick && tick_if.bundle.failover_req)) @(posedge clk_sys);
    start = cycle;
    measure_switch(start, 1'b1, latency, disc);
    $display("failover latency (bundle request): %0d sys cycles (limit 32)", latency);
    $display("discontinuity at failover, primary 300 ns ahead: %0.3f ns (limit 40 ns)", disc);
    check(latency <= 32, "failover latency within 32 sys cycles");
    check(disc <= 40.0, "discontinuity within 40 ns");
    check(tb_status.decaying, "offset nonzero after the switch");
    check(status_switch_checks > 0, "status bits compared in the cycle of the switch");

    // reload on the secondary during the decay: the offset is kept, so nothing holds
    begin
      time_t offset_before;
      int holds_before;
      int faults_before;
      wait_ticks(20);
      offset_before = offset_now;
      holds_before  = guard_holds;
      faults_before = mono_faults;
      reload_episode(4);
      wait_ticks(2);
      wait_sys(OUT_LATENCY + 2);
      $display("reload on the secondary: offset %0.3f -> %0.3f ns", ns_of(offset_before), ns_of(
               offset_now));
      check(tb_status.on_secondary && tb_status.decaying, "offset kept through the reload");
      check(abs_t(offset_now - offset_before) <= 400 * slew_step, "offset unchanged by the reload");
      check(guard_holds == holds_before && mono_faults == faults_before,
            "no guard hold at a reload on the secondary");
    end

    // sys-side fault with the primary 300 ns behind
    reset_dut();
    drift_primary(-300);
    @(negedge clk_sys);
    sys_faults[F_MONOTONIC] = 1'b1;
    start = cycle;
    measure_switch(start, 1'b1, latency, disc);
    $display("failover latency (sys-side fault): %0d sys cycles (limit 32)", latency);
    $display("discontinuity at failover, primary 300 ns behind: %0.3f ns (limit 40 ns)", disc);
    check(latency <= 32, "sys-side failover latency within 32 sys cycles");
    check(disc <= 40.0, "discontinuity within 40 ns");
    wait_decay_done(200_000);
    check(decay_cycles > 1000, "decay observed");

    // reload from the bundle with the primary 200 ns ahead: the primary reloads, the offset
    // clears, and the output holds across the invalid cycles until the primary catches up
    reset_dut();
    drift_primary(200);
    begin
      int reloads;
      bit went_invalid;
      int holds_before;
      int faults_before;
      time_t out_before;
      reloads = 0;
      went_invalid = 1'b0;
      holds_before = guard_holds;
      faults_before = mono_faults;
      out_before = tb_time;
      @(posedge clk_sys);
      while (!tick_if.tick) @(posedge clk_sys);
      #1ps;
      sys_reload_drv <= 1'b1;
      fork
        begin
          repeat (4) @(posedge clk_ref);
          #1ps;
          sys_reload_drv = 1'b0;
        end
      join_none
      repeat (120) begin
        @(posedge clk_sys);
        #1ps;
        if (reload_req) reloads++;
        if (!tb_valid) went_invalid = 1'b1;
      end
      // four ticks carry sys_reload, and the episode reloads the primary once
      check(reloads == 1, $sformatf("one reload per sys_reload episode, saw %0d", reloads));
      check(went_invalid, "output invalid during the reload");
      check(tb_valid, "output valid after the reload");
      check(tb_time == pri_hist[(cycle-OUT_LATENCY)%HIST], "output equals the reloaded primary");
      check(!tb_status.decaying, "offset cleared by the reload");
      $display("reload 200 ns below the output: %0d guard hold cycles", guard_holds - holds_before);
      check(guard_holds - holds_before > 40, "guard held the output after the reload");
      check(mono_faults > faults_before, "monotonic guard fault raised");
      check(tb_time > out_before, "output moved on after the hold");
    end

    // holdover correction on the secondary, positive and negative
    reset_dut();
    manual_switch(1'b1);
    wait_ticks(100);
    foreach (corr_amount_list[i]) begin
      time_t offset_old;
      time_t offset_new;
      int apply_count;
      time_t worst;
      corr_amount = corr_amount_list[i];
      corr_from_k = ref_k + 20;
      worst = '0;
      offset_old = offset_now;
      apply_count = 0;
      decay_check_en = 1'b0;
      repeat (400) begin
        @(posedge clk_sys);
        #1ps;
        if (dut.int_corr_apply) apply_count++;
        if (prev_run && (tb_time - prev_out) > worst) worst = tb_time - prev_out;
      end
      offset_new = offset_now;
      $display(
          "holdover correction %0.1f ns: offset %0.3f -> %0.3f ns, largest output step %0.3f ns",
          ns_of(corr_amount), ns_of(offset_old), ns_of(offset_new), ns_of(worst));
      check(apply_count == 1, "correction applied once");
      check(abs_t(offset_new - (offset_old - corr_amount)) <= 400 * slew_step,
            "offset took up minus the correction");
      check(ns_of(worst) <= 40.0, "output continuous at the correction");
      corr_fold();
    end
  endtask


  task automatic run_decay_clamp();
    int  latency;
    real disc;
    int  holds_before;
    drift_primary(300);
    @(negedge clk_sys);
    sys_faults[F_MONOTONIC] = 1'b1;
    measure_switch(cycle, 1'b1, latency, disc);
    $display("failover latency %0d sys cycles (limit 32), discontinuity %0.3f ns (limit 40 ns)",
             latency, disc);
    check(latency <= 32, "failover latency");
    check(disc <= 40.0, "discontinuity");
    holds_before = hold_cycles;
    wait_decay_done(2_000_000);
    $display(
        "decay with clamp: %0d decay cycles, %0d held interpolator cycles, %0d monotonic faults",
        decay_cycles, hold_cycles - holds_before, mono_faults);
    check(hold_cycles - holds_before > 1000, "interpolator clamped during the decay");
    check(decay_cycles > 1000, "offset decayed");
    check(mono_faults == 0, "no monotonic fault");
  endtask

  // Cross-check stand-in: the band fault clears at a restart
  bit   band_fault_model = 1'b0;
  logic restart_seen = 1'b0;

  always @(posedge clk_ref) begin
    if (xc_restart_tgl != restart_seen) begin
      restart_seen <= xc_restart_tgl;
      band_fault_model <= 1'b0;
    end
  end

  task automatic expect_reload(int max_ticks, output bit seen, output longint unsigned at);
    seen = 1'b0;
    at   = 0;
    for (int n = 0; n < max_ticks * 8 && !seen; n++) begin
      @(posedge clk_sys);
      #1ps;
      if (reload_req) begin
        seen = 1'b1;
        at   = cycle;
      end
    end
  endtask

  task automatic count_slots_to_failback(output int slots);
    slots = 0;
    while (tb_status.on_secondary || !tb_valid) begin
      @(posedge clk_sys);
      #1ps;
      if (tick_if.tick && tick_if.bundle.slot) slots++;
      if (slots > 100) break;
    end
  endtask

  always @(posedge clk_sys) begin
    if ($test$plusargs("trace") && dut.u_ctrl.state.mode != trace_state) begin
      $display("%0d: state %s", cycle, dut.u_ctrl.state.mode.name());
    end
    trace_state <= dut.u_ctrl.state.mode;
  end

  task automatic run_rephase();
    bit seen;
    longint unsigned at;
    int slots;
    int snap_rephases;

    // band-only request: re-phase goes ahead although the request stays high
    band_fault_model <= 1'b1;
    fo_req_drv <= 1'b1;
    wait_sys(20);
    check(on_secondary, "band fault failed over");
    expect_reload(3 * 1024, seen, at);
    check(seen, "re-phase while only the band fault requests failover");
    check(fo_req_drv, "request still high at the re-phase");
    wait_sys(400);
    check(!band_fault_model, "restart reached the cross-check");
    fo_req_drv <= band_fault_model;
    // excursion during the lockout: new re-phase and a fresh lockout
    wait_slot();
    wait_slot();
    @(negedge clk_sys);
    excursion_tgl = !excursion_tgl;
    expect_reload(3 * 1024, seen, at);
    check(seen, "re-phase after an excursion in the lockout");
    // an excursion seen at tick 15 of 16 puts the next re-phase on a snapshot tick, whose
    // snapshot and the next one carry no span
    wait_slot();
    do @(posedge clk_sys); while (!(tick_if.tick && tick_if.tick_num[3:0] == 4'd14));
    @(negedge clk_sys);
    excursion_tgl = !excursion_tgl;
    snap_rephases = rephase_snap_checks;
    expect_reload(64, seen, at);
    check(seen && tick_if.tick && tick_if.tick_num[3:0] == 4'd0,
          "re-phase at a snapshot tick after an excursion at tick 15");
    wait_sys(4);
    check(rephase_snap_checks == snap_rephases + 1, "span checked at a re-phase snapshot");
    count_slots_to_failback(slots);
    $display("failback %0d slots after the last re-phase (lockout %0d)", slots,
             cfg_if.active.fo_lockout);
    check(slots == int'(cfg_if.active.fo_lockout), "failback after exactly the lockout");
    check(!on_secondary, "back on the primary");

    // another cause blocks the re-phase until it has been low for a slot
    reset_dut();
    set_requests(1'b1, 1'b1);
    wait_sys(20);
    check(on_secondary, "failover");
    expect_reload(3 * 1024, seen, at);
    check(!seen, "no re-phase while another cause requests failover");
    set_requests(1'b0, 1'b0);
    expect_reload(3 * 1024, seen, at);
    check(seen, "re-phase once the request is low for a slot");

    // manual switch back during the lockout waits for the gate
    reset_dut();
    manual_switch(1'b1);
    wait_sys(20);
    check(on_secondary, "manual switch to the secondary is immediate");
    manual_switch(1'b0);
    expect_reload(3 * 1024, seen, at);
    check(seen, "re-phase after the manual switch");
    check(on_secondary, "manual switch back deferred during the re-phase");
    wait_slot();
    check(on_secondary, "manual switch back deferred during the lockout");
    set_requests(1'b1, 1'b1);
    wait_slot();
    wait_slot();
    wait_slot();
    wait_slot();
    check(on_secondary, "manual switch back deferred while a failover is requested");
    set_requests(1'b0, 1'b0);
    expect_reload(3 * 1024, seen, at);
    check(seen, "re-phase after the request cleared");
    count_slots_to_failback(slots);
    check(slots == int'(cfg_if.active.fo_lockout), "deferred switch back after the lockout");
    check(!on_secondary, "back on the primary after the gate opened");

    // committed selection of the secondary and back
    reset_dut();
    @(negedge clk_sys);
    cfg.fo_sel_secondary = 1'b1;
    cfg_if.active = cfg;
    wait_sys(20);
    check(on_secondary, "commit selecting the secondary switches at once");
    wait_sys(20);
    @(negedge clk_sys);
    cfg.fo_sel_secondary = 1'b0;
    cfg_if.active = cfg;
    wait_sys(20);
    check(on_secondary, "commit selecting the primary waits for the gate");
    count_slots_to_failback(slots);
    check(!on_secondary, "commit selecting the primary taken at the gate");
  endtask

  // clk_sys stall: the oscillator stops after its next falling edge
  task automatic stall_sys(input real stall_ns);
    u_sys_osc.stop();
    #(stall_ns);
    u_sys_osc.start();
  endtask

  // sys_reload for the given number of ref ticks, from the next clk_ref edge on
  task automatic reload_episode(input int ticks);
    @(posedge clk_ref);
    #1ps;
    sys_reload_drv = 1'b1;
    repeat (ticks) @(posedge clk_ref);
    #1ps;
    sys_reload_drv = 1'b0;
  endtask

  task automatic wait_valid(input int limit_ticks, output bit seen);
    seen = 1'b0;
    for (int n = 0; n < limit_ticks * 8 && !seen; n++) begin
      @(posedge clk_sys);
      #1ps;
      seen = tb_valid;
    end
  endtask

  // Manual switches at every phase against the ticks
  task automatic run_switch_phase();
    for (int phase = 0; phase < 16; phase++) begin
      reset_dut();
      wait_ticks(30);
      wait_sys(phase);
      manual_switch(1'b1);
      wait_sys(30);
      check(on_secondary, "switched to the secondary");
    end
    $display("%0d checks of the switch cycle and the cycle after it", switch_edge_checks);
    check(switch_edge_checks >= 32, "switch cycles checked");
  endtask

  task automatic run_skipped();
    int skipped_before;
    int reloads_before;
    int stale_before;
    bit seen;
    longint unsigned start;
    time_t out_before;

    // stall without a reload: invalid from the skipped tick for eight ticks
    wait_ticks(20);
    check(tb_valid, "valid before the stall");
    skipped_before = skipped_ticks;
    reloads_before = dut_reloads;
    stale_before   = stale_outputs;
    out_before     = tb_time;
    stall_sys(70.0);
    wait_ticks(STALE_TICKS + 3);
    wait_sys(OUT_LATENCY + 2);
    $display("stall of 70 ns: %0d skipped ticks, %0d stale output cycles",
             skipped_ticks - skipped_before, stale_outputs - stale_before);
    check(skipped_ticks - skipped_before == 1, "one skipped tick after the stall");
    check(dut_reloads == reloads_before, "no reload without sys_reload");
    check(stale_outputs - stale_before >= int'(STALE_TICKS) * 6,
          "output invalid for about eight ticks");
    check(tb_valid, "valid again after eight ticks without sys_reload");
    check(tb_time > out_before, "output moved on after the stall");

    // stall that ends in a sys_reload episode: the skipped tick carries it and reloads
    skipped_before = skipped_ticks;
    reloads_before = dut_reloads;
    fork
      stall_sys(100.0);
      begin
        #(60.0);
        sys_reload_drv <= 1'b1;
      end
    join
    repeat (4) @(posedge clk_ref);
    #1ps;
    sys_reload_drv = 1'b0;
    wait_ticks(4);
    wait_sys(OUT_LATENCY + 2);
    check(skipped_ticks - skipped_before == 1, "one skipped tick after the long stall");
    check(dut_reloads - reloads_before == 1, $sformatf(
          "one reload for the episode after the stall, saw %0d", dut_reloads - reloads_before));
    check(tb_valid, "valid after the reload");
    check(tb_time == pri_hist[(cycle-OUT_LATENCY)%HIST], "output equals the reloaded primary");

    // stall, then the episode a few ticks later: invalid until that reload is done
    wait_ticks(20);
    skipped_before = skipped_ticks;
    reloads_before = dut_reloads;
    stall_sys(50.0);
    wait_ticks(3);
    check(!tb_valid, "still invalid while waiting for the episode");
    start = cycle;
    reload_episode(4);
    wait_ticks(2);
    wait_sys(OUT_LATENCY + 2);
    check(dut_reloads - reloads_before == 1, "one reload for the late episode");
    check(tb_valid, "valid after the late episode");
    check(rule_reloads == dut_reloads, "reload count matches the rule");

    // stall inside an episode after its reload: the skipped tick with sys_reload reloads
    wait_ticks(20);
    reloads_before = dut_reloads;
    fork
      reload_episode(8);
      begin
        wait_ticks(3);
        stall_sys(45.0);
      end
    join
    wait_ticks(4);
    wait_sys(OUT_LATENCY + 2);
    check(dut_reloads - reloads_before == 2, $sformatf(
          "episode reload and one more at the skipped tick, saw %0d", dut_reloads - reloads_before
          ));
    check(tb_valid, "valid after the episode with a stall");

    // on the secondary: a skipped tick drops tb_valid too
    manual_switch(1'b1);
    wait_ticks(20);
    check(on_secondary && tb_valid, "valid on the secondary before the stall");
    stale_before = stale_outputs;
    stall_sys(70.0);
    wait_ticks(2);
    wait_sys(OUT_LATENCY + 2);
    check(!tb_valid, "invalid on the secondary after a skipped tick");
    wait_valid(STALE_TICKS + 4, seen);
    check(seen, "valid again on the secondary");
    check(stale_outputs - stale_before >= int'(STALE_TICKS) * 6,
          "invalid on the secondary for about eight ticks");
    $display("%0d reloads, %0d by the rule, %0d skipped ticks", dut_reloads, rule_reloads,
             skipped_ticks);
    check(rule_reloads == dut_reloads, "reload count matches the rule");
  endtask

  // Snapshot model: src_time at the observation of a tick that is a multiple of 16
  time_t  snap_src;
  time_t  snap_out;
  longint snap_k;

  task automatic run_refreset();
    int latency;
    real disc;
    time_t offset_before;
    time_t offset_after;
    time_t out_before;
    longint unsigned cycle_before;
    time_t gap_error;
    time_t held_gap;
    time_t frozen;
    real gap_ns;
    bit valid_seen;

    drift_primary(300);
    @(negedge clk_sys);
    sys_faults[F_MONOTONIC] = 1'b1;
    measure_switch(cycle, 1'b1, latency, disc);
    wait_ticks(200);
    offset_before = offset_now;
    out_before = tb_time;
    cycle_before = cycle;

    // ref-only reset: the count returns to zero with an empty bundle, then unseeded ticks
    // follow until the first snapshot pair
    @(posedge clk_ref);
    #1ps;
    ref_in_reset <= 1'b1;
    sec_seeded = 1'b0;
    valid_seen = 1'b0;
    repeat (10) @(posedge clk_ref);
    #1ps;
    ref_in_reset <= 1'b0;
    // first snapshot tick after the restart
    @(posedge clk_sys);
    while (!(tick_if.tick && tick_if.tick_num[3:0] == 0)) begin
      @(posedge clk_sys);
      if (tb_valid) valid_seen = 1'b1;
    end
    snap_src = src_time;
    snap_out = tb_time;
    snap_k   = longint'(tick_if.tick_num);
    frozen   = loads[loads.size()-1].clamp;
    check(!tick_if.bundle.valid, "bundle invalid before the reseed");
    check(snap_src == frozen, $sformatf(
          "src_time %h at the snapshot, the interpolator frozen at its clamp %h", snap_src, frozen));
    // reseed: secondary(snap_k) = src_time minus the latency the interpolator adds back
    @(posedge clk_ref);
    #1ps;
    sec_base   = snap_src - latency_wide;
    sec_base_k = snap_k;
    corr_total = '0;
    sec_seeded = 1'b1;
    @(posedge clk_sys);
    while (!(tick_if.tick && tick_if.bundle.valid)) begin
      @(posedge clk_sys);
      if (tb_valid) valid_seen = 1'b1;
    end
    check(sec_at(snap_k) + latency_wide == snap_src,
          "reseeded secondary plus latency equals src_time");
    wait_sys(20);
    check(!valid_seen, "tb_valid low from the end of the reset to the first valid tick");
    check(tb_valid, "tb_valid back after the reseed");
    check(on_secondary, "select kept through the ref reset");
    offset_after = offset_now;
    // the output holds while clk_ref is away, so it loses the outage but never gains
    gap_error = (tb_time - out_before) - time_t'(cycle - cycle_before) * time_t'(inc);
    gap_ns = ns_of(gap_error);
    $display(
        "ref-only reset during decay: offset %0.3f -> %0.3f ns, output advance minus elapsed time %0.3f ns",
        ns_of(offset_before), ns_of(offset_after), gap_ns);
    check(abs_t(offset_after - offset_before) <= time_t'(4096) * slew_step,
          "offset kept, not counted twice");
    // The source is invalid from the cycle in which clk_sys sees the reset, but the
    // interpolator still loads a tick observed after that and runs on to its clamp. The
    // held output therefore sits up to two ticks below the frozen source plus the offset.
    held_gap = snap_src + offset_before - snap_out;
    $display("held output %0.3f ns below the frozen source plus the offset", ns_of(held_gap));
    check(!held_gap[TIME_W-1] && held_gap <= 2 * TICK_STEP + time_t'(4096) * slew_step, $sformatf(
          "held output %0.3f ns below the frozen source plus the offset", ns_of(held_gap)));
    check(gap_ns < 40.0, "output gains nothing across the reset");
    wait_decay_done(400_000);
  endtask

  // clk_ref reset of reset_ns from now. The secondary is then reseeded from the first
  // snapshot tick that clk_sys observes after the reset, as the secondary timer does.
  task automatic ref_reset_reseed(input real reset_ns);
    time_t  src;
    longint k;
    ref_in_reset <= 1'b1;
    sec_seeded   <= 1'b0;
    #(reset_ns);
    ref_in_reset <= 1'b0;
    @(posedge clk_sys);
    while (!(tick_if.tick && tick_if.tick_num != 0 && tick_if.tick_num[3:0] == 0)) begin
      @(posedge clk_sys);
    end
    src = src_time;
    k   = longint'(tick_if.tick_num);
    @(posedge clk_ref);
    #1ps;
    sec_base   = src - latency_wide;
    sec_base_k = k;
    corr_total = '0;
    sec_seeded = 1'b1;
  endtask

  // A clk_sys stall of stall_ns against a clk_ref reset of reset_ns that starts reset_at
  // after the start of the stall (before it if negative). With seed set the stall ends
  // while clk_ref is in reset, or before clk_sys has seen a tick after it: tb_valid is low
  // from the third edge after the restart until the primary has been reloaded at the first
  // tick with a valid secondary. Otherwise clk_sys never saw the reset, and the stall counts
  // as a skipped tick: low for eight ticks and no reload.
  task automatic stall_against_reset(input real stall_ns, input real reset_at,
                                     input real reset_ns, input bit seed);
    int              stalls_before;
    int              seeds_before;
    int              sys_reloads_before;
    int              ticks_low;
    bit              low_throughout;
    bit              reload_seen;
    bit              returned;
    longint unsigned reload_at;
    longint unsigned rise_at;
    time_t           out_before;
    realtime         stop_at;
    real             lost_ns;

    wait_ticks(40);
    check(tb_valid && !on_secondary, "valid on the primary before the stall");
    stalls_before      = stalls_seen;
    seeds_before       = seed_reloads;
    sys_reloads_before = dut_reloads;
    low_throughout     = 1'b1;
    reload_seen        = 1'b0;
    returned           = 1'b0;
    ticks_low          = 0;
    reload_at          = 0;
    rise_at            = 0;
    fork
      begin
        if (reset_at > 0.0) #(reset_at);
        ref_reset_reseed(reset_ns);
      end
      begin
        if (reset_at < 0.0) #(-reset_at);
        out_before = tb_time;
        stop_at    = $realtime;
        stall_sys(stall_ns);
        repeat (3) @(posedge clk_sys);
        for (int n = 0; n < 4000 && !returned; n++) begin
          #1ps;
          if (reload_req) begin
            reload_seen = 1'b1;
            reload_at   = cycle;
          end
          if (tb_valid && n == 0) low_throughout = 1'b0;
          if (tb_valid) begin
            returned = 1'b1;
            rise_at  = cycle;
          end else begin
            if (tick_if.tick) ticks_low++;
          end
          if (!returned) @(posedge clk_sys);
        end
      end
    join
    check(low_throughout, "tb_valid low from the third edge after the restart");
    check(returned, "tb_valid returns after the stall");
    check(stalls_seen - stalls_before == 1, $sformatf(
          "one stall seen, saw %0d", stalls_seen - stalls_before));
    check(dut_reloads == sys_reloads_before, "no sys_reload reload");
    if (seed) begin
      check(reload_seen && seed_reloads - seeds_before == 1, "one reload from the reseeded secondary");
      check(rise_at >= reload_at + RELOAD_SETTLE &&
            rise_at <= reload_at + RELOAD_SETTLE + OUT_LATENCY + 2, $sformatf(
            "tb_valid back %0d cycles after the reload", rise_at - reload_at));
    end else begin
      check(!reload_seen, "no reload after a reset that clk_sys never saw");
      check(ticks_low >= int'(STALE_TICKS), $sformatf(
            "tb_valid low for eight ticks, %0d seen", ticks_low));
    end

    // one rise, and the output follows the primary again
    for (int n = 0; n < 200; n++) begin
      @(posedge clk_sys);
      #1ps;
      if (!tb_valid) low_throughout = 1'b0;
    end
    check(low_throughout, "tb_valid stays high after its return");
    check(tb_time == pri_hist[(cycle-OUT_LATENCY)%HIST], "output equals the primary");
    lost_ns = ($realtime - stop_at) - ns_of(tb_time - out_before);
    $display("stall %0.0f ns, reset %0.0f ns from %0.0f ns: low for %0d ticks, %s, time lost %0.1f ns",
             stall_ns, reset_ns, reset_at, ticks_low, reload_seen ? "reloaded" : "not reloaded",
             lost_ns);
  endtask

  task automatic run_stall_reset();
    real lengths[5] = '{100.0, 300.0, 1000.0, 3000.0, 10000.0};
    foreach (lengths[i]) begin
      // the reset starts in the stall and the stall ends inside it
      stall_against_reset(lengths[i], lengths[i] / 2.0, lengths[i] / 2.0 + 150.0, 1'b1);
      // the reset starts before the stall and the stall ends inside it
      stall_against_reset(lengths[i], -40.0, lengths[i] + 140.0, 1'b1);
      // the reset starts before the stall and the stall ends 30 ns after it
      stall_against_reset(lengths[i], -40.0, lengths[i] + 10.0, 1'b1);
      // the reset lies inside the stall, which ends 30 ns after it
      stall_against_reset(lengths[i], 10.0, lengths[i] - 40.0, 1'b0);
    end
    $display("%0d stalls seen, %0d reloads from the reseeded secondary, %0d guard holds",
             stalls_seen, seed_reloads, guard_holds);
    check(mono_faults == 0, "no monotonic fault");
  endtask

  // Sources near a multiple of 2^32 ns, where the output adder carries into or borrows from
  // the top segment while the offset is not zero
  localparam time_t WRAP = time_t'(64'h1_0000_0000) * NS;
  localparam time_t WRAP_LEAD = time_t'(80_000) * NS;

  task automatic restart_at(time_t base);
    @(negedge clk_sys);
    rst_n = 1'b0;
    @(posedge clk_ref);
    #1ps;
    sec_base   = base;
    sec_base_k = ref_k;
    corr_total = '0;
    reset_dut();
  endtask

  task automatic cross_wrap(input longint drift_ns, output int crossing);
    int latency;
    real disc;
    int n;
    restart_at(WRAP - WRAP_LEAD);
    drift_primary(drift_ns);
    @(negedge clk_sys);
    sys_faults[F_MONOTONIC] = 1'b1;
    measure_switch(cycle, 1'b1, latency, disc);
    check(latency <= 32 && disc <= 40.0, "switch before the crossing");
    crossing = 0;
    n = 0;
    while (tb_time < WRAP + time_t'(2_000) * NS && n < 100_000) begin
      time_t source;
      @(posedge clk_sys);
      #1ps;
      n++;
      source = int_hist[(cycle-OUT_LATENCY)%HIST];
      if ((tb_time >= WRAP) != (source >= WRAP)) begin
        crossing++;
        check(abs_t(tb_time - source) <= time_t'(400) * NS, $sformatf(
              "output %h across 2^32 ns from its source %h", tb_time, source));
      end
    end
    check(tb_time >= WRAP + time_t'(2_000) * NS, "output passed 2^32 ns");
    check(tb_status.decaying, "offset still decaying after the crossing");
  endtask

  task automatic run_wrap();
    int crossing;
    cross_wrap(300, crossing);
    $display("positive offset: output past 2^32 ns ahead of its source for %0d cycles", crossing);
    check(crossing > 50, "output crossed 2^32 ns ahead of its source");
    cross_wrap(-300, crossing);
    $display("negative offset: output below 2^32 ns behind its source for %0d cycles", crossing);
    check(crossing > 50, "output crossed 2^32 ns behind its source");
  endtask

  // Sources 2 s apart, beyond the 2^62 LSB clip of the switch gap
  localparam time_t JUMP = time_t'(2_000_000_000) * NS;
  localparam time_t GAP_CLIP = time_t'(1) << 62;

  task automatic run_gap_clip();
    time_t out_before;
    time_t held;
    bit exact;
    int holds;
    logic signed [63:0] offset_reg;

    // secondary 2 s ahead: the switch takes up -2^62 LSB and the output steps by the rest
    wait_ticks(100);
    @(posedge clk_ref);
    #1ps;
    sec_base = sec_base + JUMP;
    wait_ticks(8);
    check(dut.int_time - pri_time > JUMP - time_t'(1_000) * NS, "interpolator 2 s ahead");
    gap_clipped = 1'b1;
    out_before = tb_time;
    @(negedge clk_sys);
    sys_faults[F_MONOTONIC] = 1'b1;
    exact = 1'b0;
    repeat (60) begin
      @(posedge clk_sys);
      #1ps;
      if (tb_status.on_secondary && offset_now == -GAP_CLIP) exact = 1'b1;
      check(!tb_status.on_secondary || abs_t(offset_now) <= GAP_CLIP, "offset within the clip");
    end
    check(tb_status.on_secondary, "failed over to the secondary 2 s ahead");
    check(exact, "switch offset clipped to -2^62 LSB");
    check(tb_valid && !tb_status.guard_hold, "output valid and not held after the forward step");
    check(abs_t(tb_time - out_before - (JUMP - GAP_CLIP)) < time_t'(1_000) * NS, $sformatf(
          "output stepped %0.3f ns, the gap beyond the clip", ns_of(tb_time - out_before)));
    $display("secondary 2 s ahead: output stepped %0.3f ns at the switch", ns_of(
             tb_time - out_before));
    gap_clipped = 1'b0;

    // primary 2 s ahead: the clipped offset leaves the new output 0.93 s low, so the guard
    // holds it
    reset_dut();
    wait_ticks(100);
    @(negedge clk_sys);
    pri_jump = JUMP;
    wait_ticks(8);
    check(pri_time - dut.int_time > JUMP - time_t'(1_000) * NS, "primary 2 s ahead");
    gap_clipped = 1'b1;
    @(negedge clk_sys);
    sys_faults[F_MONOTONIC] = 1'b1;
    while (!tb_status.on_secondary) @(posedge clk_sys);
    repeat (4) @(posedge clk_sys);
    #1ps;
    held = tb_time;
    holds = 0;
    repeat (2_000) begin
      @(posedge clk_sys);
      #1ps;
      if (tb_status.guard_hold && monotonic_fault && tb_time == held) holds++;
    end
    $display("primary 2 s ahead: output held for %0d of 2000 cycles", holds);

    // the held output hides the offset, so it is read where the failover checker reads it
    offset_reg = {dut.u_out.high_q, dut.u_out.low_d_q};
    check(offset_reg > 0 && 64'(GAP_CLIP) - offset_reg < 64'(time_t'(1_000) * NS), $sformatf(
          "offset %0.3f ns after the switch, the clip is +2^62 LSB", ns_of(time_t'(offset_reg))));
    check(holds == 2_000, "guard holds the output above the clipped switch");
    gap_clipped = 1'b0;
  endtask

  // A failover request that the first bundles after a clk_sys reset already carry, with the
  // secondary at 3 s. The switch must take up old source minus new source, so the output
  // stays within the discontinuity bound of the secondary.
  task automatic run_reset_request();
    @(negedge clk_sys);
    rst_n = 1'b0;
    @(posedge clk_ref);
    #1ps;
    sec_base   = time_t'(64'd3_000_000_000) * NS;
    sec_base_k = ref_k;
    fo_req_drv = 1'b1;
    wait_sys(4);
    repeat (2) @(posedge clk_ref);
    @(negedge clk_sys);
    rst_n = 1'b1;
    wait_ticks(50);
    check(tb_status.on_secondary && tb_valid, "output valid on the secondary");
    check(offset_known, "output offset known");
    $display("failover request from the first tick: output minus secondary %0.3f ns", ns_of(
             offset_now));
    check(abs_t(offset_now) <= time_t'(40) * NS, $sformatf(
          "output %0.3f ns from the secondary after the switch, bound 40 ns", ns_of(offset_now)));
  endtask

  // Short clk_sys stalls with clk_ref running. Each restart edge records the gap since the
  // previous rising edge and the clk_ref edges that fell inside it.
  realtime sys_last_rise = 0.0;
  realtime sys_gap = 0.0;
  int      ref_edges = 0;
  int      ref_edges_at_rise = 0;
  int      gap_ref_edges = 0;
  realtime ref_edge_at = 0.0;

  always @(posedge clk_ref) begin
    ref_edges++;
    ref_edge_at = $realtime;
  end

  // Lag of tb_time behind the crystal, less the output pipeline. The secondary model is
  // the crystal here, since it is never reseeded or trimmed in these runs.
  function automatic real output_lag();
    return ns_of(sec_at(ref_k)) + ($realtime - ref_edge_at) - ns_of(tb_time) -
        real'(OUT_LATENCY) * sys_period;
  endfunction

  always @(posedge clk_sys) begin
    if (sys_last_rise > 0.0 && $realtime - sys_last_rise > 1.5 * sys_period) begin
      sys_gap       = $realtime - sys_last_rise;
      gap_ref_edges = ref_edges - ref_edges_at_rise;
    end
    sys_last_rise     = $realtime;
    ref_edges_at_rise = ref_edges;
  end

  typedef struct {
    int  count;
    int  low_min;
    int  low_max;
    real lag_min;
    real lag_max;
  } stall_class_t;

  function automatic void class_add(ref stall_class_t c, input int low, input real lag);
    if (c.count == 0 || low < c.low_min) c.low_min = low;
    if (c.count == 0 || low > c.low_max) c.low_max = low;
    if (c.count == 0 || lag < c.lag_min) c.lag_min = lag;
    if (c.count == 0 || lag > c.lag_max) c.lag_max = lag;
    c.count++;
  endfunction

  // One stall of stall_ns that starts phase_ns after a clk_ref edge. A stall that spans at
  // most one clk_ref edge is not seen: tb_valid stays high and the output adds the lost
  // time to its lag. Otherwise tb_valid is low from the third edge after the restart.
  // Without a reload the lag again grows by the lost time. The reload of a sys_reload
  // episode wins back all the lag, to within half a cycle, which is the phase of the tick
  // observation against the latency compensation.
  task automatic short_stall(input real stall_ns, input real phase_ns,
                             ref stall_class_t unseen, ref stall_class_t kept,
                             ref stall_class_t reloaded);
    int      reloads_before;
    int      still_before;
    int      low_cycles;
    int      last_low;
    bit      low_at_third;
    real     lost_ns;
    real     lag_before;
    real     lag_after;
    bit      reload;

    for (int n = 0; n < 40; n++) begin
      @(posedge clk_sys);
      if (!tb_valid) n = 0;
    end
    @(posedge clk_ref);
    #(phase_ns);
    @(posedge clk_sys);
    #1ps;
    lag_before     = output_lag();
    reloads_before = dut_reloads;
    still_before   = still_samples;
    low_cycles     = 0;
    last_low       = 0;
    low_at_third   = 1'b0;
    stall_sys(stall_ns);
    for (int n = 1; n <= 400; n++) begin
      @(posedge clk_sys);
      #1ps;
      if (!tb_valid) begin
        low_cycles++;
        last_low = n;
      end
      if (n == 3) low_at_third = !tb_valid;
    end
    lost_ns   = sys_gap - sys_period;
    lag_after = output_lag();
    reload    = dut_reloads != reloads_before;
    $display("stall %5.1f ns at %4.1f ns: lost %6.2f ns, %0d edges, %0d still, %s, tb_valid low %3d cycles to edge %3d, lag %8.3f to %8.3f ns",
             stall_ns, phase_ns, lost_ns, gap_ref_edges, still_samples - still_before,
             reload ? "reloaded" : "no reload", low_cycles, last_low, lag_before, lag_after);
    check(tb_valid && !on_secondary, "valid on the primary after the stall");
    check(last_low < 300, "tb_valid high for 100 cycles at the end");
    check(dut_reloads - reloads_before <= 1, "at most one reload per stall");
    check(reload == (still_samples - still_before >= 2),
          "a reload exactly after an episode of two or more still samples");
    if (gap_ref_edges <= 1) begin
      check(low_cycles == 0 && !reload, $sformatf(
            "stall over %0d clk_ref edge not seen, tb_valid low %0d cycles", gap_ref_edges,
            low_cycles));
      check(lag_after - lag_before > lost_ns - 0.01 && lag_after - lag_before < lost_ns + 0.01,
            $sformatf("lag grew by %0.3f ns over an unseen stall, lost %0.3f ns",
                      lag_after - lag_before, lost_ns));
      class_add(unseen, low_cycles, lag_after - lag_before);
    end else begin
      check(low_at_third, "tb_valid low from the third edge after the restart");
      if (reload) begin
        check(lag_after > -sys_period / 2.0 - 0.01 && lag_after < sys_period / 2.0 + 0.01,
              $sformatf("lag %0.3f ns after the reload, lost %0.3f ns", lag_after, lost_ns));
        class_add(reloaded, low_cycles, lag_after);
      end else begin
        check(lag_after - lag_before > lost_ns - 0.01 && lag_after - lag_before < lost_ns + 0.01,
              $sformatf("lag grew by %0.3f ns without a reload, lost %0.3f ns",
                        lag_after - lag_before, lost_ns));
        class_add(kept, low_cycles, lag_after - lag_before);
      end
    end
  endtask

  task automatic report_class(input string name, input stall_class_t c);
    $display("%s: %0d stalls, tb_valid low %0d to %0d cycles, lag %0.3f to %0.3f ns", name,
             c.count, c.low_min, c.low_max, c.lag_min, c.lag_max);
  endtask

  task automatic run_short_stall();
    stall_class_t unseen;
    stall_class_t kept;
    stall_class_t reloaded;
    unseen   = '{default: 0};
    kept     = '{default: 0};
    reloaded = '{default: 0};
    lost_model = 1'b1;
    wait_ticks(20);
    for (int length = 10; length <= 120; length += 5) begin
      for (int phase = 0; phase < 4; phase++) begin
        short_stall(real'(length), 0.5 + 5.0 * phase, unseen, kept, reloaded);
      end
    end
    report_class("not seen, lag added", unseen);
    report_class("seen, no reload, lag added", kept);
    report_class("seen and reloaded, lag after", reloaded);
    check(unseen.count > 0 && kept.count > 0 && reloaded.count > 0,
          "stalls of all three kinds");
    check(mono_faults == 0, "no monotonic fault");
    check(rule_reloads == dut_reloads, "reload count matches the rule");
  endtask

  // XC_LATENCY raised and lowered. The interpolator only moves forward: it holds while the
  // clamp lies below its value and resumes once the clamp passes it.
  int    latency_holds = 0;
  int    latency_runs = 0;
  time_t latency_prev;
  bit    latency_prev_ok = 1'b0;
  time_t latency_wide_prev;

  always @(posedge clk_sys) begin
    // the cycle that lowers the latency still shows the value of the old one
    if (rst_n && latency_moving && latency_prev_ok && dut.int_loaded && !tick_if.tick &&
        tick_if.bundle.valid && latency_wide >= latency_wide_prev) begin
      time_t clamp;
      clamp = tick_if.bundle.sec_next + latency_wide;
      check(dut.int_time >= latency_prev, $sformatf(
            "interpolator decreased %h -> %h", latency_prev, dut.int_time));
      check(dut.int_time <= clamp || dut.int_time == latency_prev, $sformatf(
            "interpolator %h moved above its clamp %h", dut.int_time, clamp));
      if (dut.int_time > clamp) latency_holds++;
      else latency_runs++;
    end
    latency_wide_prev = latency_wide;
    latency_prev = dut.int_time;
    latency_prev_ok = rst_n && dut.int_loaded;
  end

  task automatic latency_swing(input longint unsigned amount_ns);
    logic [31:0] nominal;
    nominal = cfg_if.active.xc_latency;
    latency_moving = 1'b1;
    interp_check_en = 1'b0;
    decay_check_en = 1'b0;
    @(negedge clk_sys);
    cfg_if.active.xc_latency = nominal + 32'(amount_ns << OFFSET_FRAC_W);
    wait_ticks(10);
    @(negedge clk_sys);
    cfg_if.active.xc_latency = nominal;
    // each held tick gives back one tick of the lowered latency
    wait_ticks(int'(amount_ns / 20) + 10);
    latency_moving = 1'b0;
    wait_ticks(4);
    interp_check_en = 1'b1;
    decay_check_en = 1'b1;
    wait_ticks(4);
  endtask

  task automatic run_latency_lower();
    latency_swing(400);
    check(!tb_status.on_secondary && tb_valid, "output on the primary");
    manual_switch(1'b1);
    wait_ticks(200);
    check(tb_status.on_secondary, "manual switch to the secondary");
    latency_swing(400);
    check(tb_status.on_secondary && tb_valid, "output on the secondary");
    check(mono_faults == 0, "no monotonic fault");
    $display("latency swing: %0d held cycles, %0d running cycles", latency_holds, latency_runs);
    check(latency_holds > 0, "interpolator held above the lowered clamp");
  endtask

  // Vote levels as the tick bridge keeps them, changed between clk_sys edges
  task automatic set_distrust(input bit distrusted, input bit blamed);
    @(negedge clk_sys);
    tick_if.sec_distrusted_kept = distrusted;
    tick_if.pri_blamed_kept = blamed;
  endtask

  // Holds on the primary for the given cycles, and returns the cycles with tb_valid low
  task automatic stay_on_primary(input int cycles, input string why, output int low);
    low = 0;
    repeat (cycles) begin
      @(posedge clk_sys);
      #1ps;
      check(!on_secondary && !tb_status.on_secondary, why);
      if (!tb_valid) low++;
    end
  endtask

  // Trust returns at the next falling edge, and the switch must follow within the bound
  task automatic trust_and_switch(input string what);
    int latency;
    real disc;
    set_distrust(1'b0, 1'b0);
    measure_switch(cycle, 1'b1, latency, disc);
    $display("%s: switch %0d cycles after trust returned, discontinuity %0.3f ns", what,
             latency, disc);
    check(latency <= 32, {what, ": switch within 32 cycles of trust"});
    check(disc <= 40.0, {what, ": discontinuity within 40 ns"});
  endtask

  // A request on the primary that meets a distrusted secondary
  task automatic run_distrust_request();
    int low;
    drift_primary(300);
    set_distrust(1'b1, 1'b0);
    @(negedge clk_sys);
    fo_req_drv <= 1'b1;
    stay_on_primary(3000, "bundle request kept on the primary while distrusted", low);
    $display("bundle request against a distrusted secondary: tb_valid low %0d of 3000 cycles",
             low);
    check(low >= 3000 - 2 * int'(OUT_LATENCY) - 20, "tb_valid low while both are distrusted");
    check(tb_status.both_bad && both_bad, "both_bad with the request and the distrust");
    trust_and_switch("bundle request");
    wait_sys(40);
    check(tb_valid && tb_status.on_secondary && !tb_status.both_bad,
          "valid on the secondary once trusted");

    // the clk_sys fault path, and a request that ends before the trust returns
    reset_dut();
    set_distrust(1'b1, 1'b0);
    @(negedge clk_sys);
    sys_faults[F_MONOTONIC] = 1'b1;
    stay_on_primary(2000, "clk_sys fault kept on the primary while distrusted", low);
    check(tb_status.both_bad && !tb_valid, "both_bad and tb_valid low on a clk_sys fault");
    @(negedge clk_sys);
    sys_faults[F_MONOTONIC] = 1'b0;
    stay_on_primary(200, "on the primary after the fault ended", low);
    check(!tb_status.both_bad && tb_valid, "valid again once the request ended");
    set_distrust(1'b0, 1'b0);
    stay_on_primary(2000, "no switch when trust returns without a request", low);
    check(low == 0, "tb_valid stays high");
    check(bad_cycles > 4000, "both-bad cycles modelled");
  endtask

  // Manual switch and a commit that selects the secondary wait for trust
  task automatic run_distrust_manual();
    int low;
    wait_ticks(40);
    set_distrust(1'b1, 1'b0);
    manual_switch(1'b1);
    stay_on_primary(3000, "manual switch held while distrusted", low);
    check(low == 0 && !tb_status.both_bad, "a held manual switch leaves the output valid");
    trust_and_switch("manual switch");

    reset_dut();
    wait_ticks(40);
    set_distrust(1'b1, 1'b0);
    @(negedge clk_sys);
    cfg.fo_sel_secondary = 1'b1;
    cfg_if.active = cfg;
    stay_on_primary(3000, "commit selecting the secondary held while distrusted", low);
    check(low == 0 && !tb_status.both_bad, "a held commit leaves the output valid");
    trust_and_switch("commit");
    @(negedge clk_sys);
    cfg.fo_sel_secondary = 1'b0;
    cfg_if.active = cfg;
  endtask

  // Manual switch to the secondary, kept in holdover by another cause
  task automatic hold_on_secondary(input int ticks);
    manual_switch(1'b1);
    @(negedge clk_sys);
    failover_req_other = 1'b1;
    wait_ticks(ticks);
  endtask

  // Both distrusted, and the other cause ends: nothing left but the distrust blocks the
  // re-phase
  task automatic distrust_both_in_holdover();
    hold_on_secondary(200);
    set_distrust(1'b1, 1'b1);
    @(negedge clk_sys);
    failover_req_other = 1'b0;
  endtask

  // Distrust on the secondary with a sound primary, the output about gap_ns from the
  // primary: out at once, no re-phase, and the offset takes up the gap with no step
  task automatic fall_back_now(input string phase, input longint gap_ns);
    int latency;
    real disc;
    longint unsigned start;
    logic restart_before;
    restart_before = xc_restart_tgl;
    set_distrust(1'b1, 1'b0);
    start = cycle;
    while (on_secondary && cycle - start < 100) @(posedge clk_sys);
    check(cycle - start <= FALL_BACK_LIMIT, $sformatf(
          "%s: select left the distrusted secondary after %0d cycles", phase, cycle - start));
    measure_switch(start, 1'b0, latency, disc);
    $display("%s: failback %0d cycles after the distrust, step %0.3f ns, offset %0.3f ns", phase,
             latency, disc, ns_of(offset_now));
    check(xc_restart_tgl == restart_before, {phase, ": no re-phase before the failback"});
    check(disc <= 0.01, {phase, ": no step at the failback"});
    if (gap_ns != 0) begin
      check(tb_status.decaying && abs_t(offset_now) > time_t'(gap_ns / 2) * NS,
            {phase, ": offset takes up the gap to the primary"});
    end
  endtask

  task automatic run_distrust_failback();
    bit seen;
    longint unsigned at;
    int low;

    // holdover, re-phase blocked by another cause
    hold_on_secondary(100);
    drift_primary(300);
    check(on_secondary && tb_status.holdover, "in holdover");
    fall_back_now("holdover", 300);
    wait_decay_done(200_000);
    // the manual request still stands and waits for trust
    stay_on_primary(500, "manual request held after the failback", low);
    check(low == 0, "valid on the primary after the failback");

    // re-phase due: the other cause ends in the cycle the distrust rises
    reset_dut();
    hold_on_secondary(100);
    drift_primary(-200);
    @(negedge clk_sys);
    failover_req_other = 1'b0;
    wait_slot();
    wait_slot();
    @(posedge clk_sys);
    #1ps;
    check(dut.u_ctrl.state.mode.name() == "ST_REPHASE", "re-phase pending");
    fall_back_now("re-phase due", 200);
    expect_reload(3 * 1024, seen, at);
    check(!seen, "no re-phase after the failback");

    // lockout, with the primary off the output after its re-phase
    reset_dut();
    manual_switch(1'b1);
    manual_switch(1'b0);
    expect_reload(3 * 1024, seen, at);
    check(seen, "re-phase after the manual switch");
    wait_slot();
    drift_primary(150);
    check(tb_status.lockout, "in lockout");
    fall_back_now("lockout", 150);

    // ready, with the gate shut by the manual request
    reset_dut();
    manual_switch(1'b1);
    expect_reload(3 * 1024, seen, at);
    check(seen, "re-phase after the manual switch");
    repeat (int'(cfg_if.active.fo_lockout) + 1) wait_slot();
    drift_primary(-250);
    check(on_secondary && !tb_status.lockout && !tb_status.holdover, "in ready");
    fall_back_now("ready", 250);
    trust_and_switch("manual request after the failback");
    check(fall_backs == 4, $sformatf("four failbacks modelled, saw %0d", fall_backs));
  endtask

  // Both distrusted on the secondary: kept there, invalid, no re-phase until the primary
  // blame ends, then out at once
  task automatic run_distrust_both();
    bit seen;
    longint unsigned at;
    int low;
    distrust_both_in_holdover();
    low = 0;
    repeat (4 * 1024 * 8) begin
      @(posedge clk_sys);
      #1ps;
      check(on_secondary, "kept on the secondary with both distrusted");
      check(!reload_req, "no re-phase from a distrusted secondary");
      if (!tb_valid) low++;
    end
    $display("both distrusted: tb_valid low %0d of %0d cycles", low, 4 * 1024 * 8);
    check(low >= 4 * 1024 * 8 - 2 * int'(OUT_LATENCY), "tb_valid low with both distrusted");
    check(tb_status.both_bad, "both_bad on the secondary");
    fall_back_now("primary blame ended", 0);
    check(tb_valid, "valid on the primary");

    // trust returns with both blames over: the re-phase goes ahead
    reset_dut();
    distrust_both_in_holdover();
    expect_reload(3 * 1024, seen, at);
    check(!seen, "no re-phase while distrusted");
    set_distrust(1'b0, 1'b0);
    expect_reload(3 * 1024, seen, at);
    check(seen, "re-phase once trusted");
  endtask

  // The distrusted level kept across a ref-only reset and a lost clk_ref, for 2^(W-10) + 2
  // valid slot ticks, while the vote comes back without it and a request is raised
  task automatic hold_then_switch(input string what, input int slot_ticks_expected);
    int slots;
    int low;
    slots = 0;
    low = 0;
    while (!on_secondary && slots < slot_ticks_expected + 4) begin
      @(posedge clk_sys);
      #1ps;
      if (tick_if.tick && tick_if.bundle.valid && tick_if.bundle.slot) slots++;
      if (!tb_valid) low++;
    end
    $display("%s: switch after %0d valid slot ticks, tb_valid low %0d cycles", what, slots, low);
    check(slots == slot_ticks_expected, $sformatf(
          "%s: switch after %0d valid slot ticks, expected %0d", what, slots,
          slot_ticks_expected));
  endtask

  task automatic set_slow_win(input logic [4:0] slow_win);
    @(negedge clk_sys);
    cfg.det_slow_win = slow_win;
    cfg_if.active = cfg;
  endtask

  // Stays on the secondary for the given valid slot ticks, counting the cycles with both_bad
  task automatic secondary_for_slots(input int slot_ticks, input string why, output int bad,
                                     output int cycles);
    int slots;
    slots  = 0;
    bad    = 0;
    cycles = 0;
    while (slots < slot_ticks) begin
      @(posedge clk_sys);
      #1ps;
      check(on_secondary, why);
      if (tb_status.both_bad) bad++;
      cycles++;
      if (tick_if.tick && tick_if.bundle.valid && tick_if.bundle.slot) slots++;
    end
  endtask

  // Both distrusted on the secondary when a ref-only reset begins, and the vote comes back
  // without either
  task automatic both_distrusted_over_ref_reset();
    reset_dut();
    distrust_both_in_holdover();
    ref_reset_reseed(400.0);
    set_distrust(1'b0, 1'b0);
  endtask

  // Distrusted when a ref-only reset begins, and the vote comes back without it
  task automatic distrust_over_ref_reset();
    wait_ticks(40);
    set_distrust(1'b1, 1'b0);
    wait_ticks(40);
    ref_reset_reseed(400.0);
    set_distrust(1'b0, 1'b0);
  endtask

  task automatic run_distrust_refreset();
    int expected;
    set_slow_win(5'd10);
    expected = hold_slots_of(5'd10);
    distrust_over_ref_reset();
    @(negedge clk_sys);
    fo_req_drv <= 1'b1;
    hold_then_switch("ref-only reset", expected);

    reset_dut();
    set_distrust(1'b1, 1'b0);
    wait_ticks(40);
    @(negedge clk_sys);
    lost_ref = 1'b1;
    wait_sys(300);
    @(negedge clk_sys);
    lost_ref = 1'b0;
    set_distrust(1'b0, 1'b0);
    @(negedge clk_sys);
    fo_req_drv <= 1'b1;
    hold_then_switch("lost clk_ref", expected);

    // on the secondary with both distrusted, the primary blame is kept as well
    both_distrusted_over_ref_reset();
    begin
      int bad;
      int cycles;
      bit seen;
      longint unsigned at;
      secondary_for_slots(expected, "kept on the secondary while both blames are held", bad,
                          cycles);
      $display("both held over a ref-only reset: both_bad %0d cycles", bad);
      check(bad > 1000, "both_bad while both blames are held");
      expect_reload(3 * 1024, seen, at);
      check(seen, "re-phase once the hold has ended");
    end
    set_slow_win(cfg_reset().det_slow_win);
  endtask

  // Second outage inside the hold of the first: what the first hold kept stays held, and the
  // hold restarts when the second outage ends
  task automatic lost_ref_outage();
    @(negedge clk_sys);
    lost_ref = 1'b1;
    wait_sys(300);
    @(negedge clk_sys);
    lost_ref = 1'b0;
  endtask

  task automatic primary_for_slots(input int slot_ticks, input string why);
    int slots;
    slots = 0;
    while (slots < slot_ticks) begin
      @(posedge clk_sys);
      #1ps;
      check(!on_secondary && !tb_status.on_secondary, why);
      if (tick_if.tick && tick_if.bundle.valid && tick_if.bundle.slot) slots++;
    end
  endtask

  task automatic run_nested_distrust();
    int expected;
    int low;
    int bad;
    int cycles;
    bit seen;
    longint unsigned at;
    set_slow_win(5'd10);
    expected = hold_slots_of(5'd10);

    // a manual switch after a ref-only reset, then a lost clk_ref
    distrust_over_ref_reset();
    manual_switch(1'b1);
    primary_for_slots(1, "manual switch held in the first hold");
    fork
      lost_ref_outage();
      stay_on_primary(302, "manual switch held in the second outage", low);
    join
    hold_then_switch("manual switch, second outage lost clk_ref", expected);

    // a bundle request after a lost clk_ref, then a ref-only reset
    reset_dut();
    set_distrust(1'b1, 1'b0);
    wait_ticks(40);
    lost_ref_outage();
    set_distrust(1'b0, 1'b0);
    @(negedge clk_sys);
    fo_req_drv <= 1'b1;
    primary_for_slots(1, "bundle request held in the first hold");
    ref_reset_reseed(400.0);
    check(!on_secondary, "bundle request held in the second outage");
    hold_then_switch("bundle request, second outage ref-only reset", expected);

    // on the secondary with both distrusted, the blame is kept through both holds as well, so
    // there is no fall back and both_bad stays high until the second hold has passed
    both_distrusted_over_ref_reset();
    secondary_for_slots(1, "kept on the secondary in the first hold", bad, cycles);
    lost_ref_outage();
    secondary_for_slots(expected, "kept on the secondary while both blames are held", bad, cycles);
    $display("both held over a second outage: both_bad %0d of %0d cycles", bad, cycles);
    check(bad == cycles, "both_bad for the whole hold after the second outage");
    expect_reload(3 * 1024, seen, at);
    check(seen, "re-phase once the second hold has ended");
    set_slow_win(cfg_reset().det_slow_win);
  endtask

  // A held request still counts at the slot tick that ends the hold, and the holdover waits
  // for this many low slot ticks after it
  localparam int unsigned LOW_SLOT_TICKS = 2;

  task automatic run_nested_request();
    int expected;
    int slots;
    int bad;
    bit seen;
    set_slow_win(5'd10);
    expected = hold_slots_of(5'd10);

    // on the secondary the held request without the band fault blocks the re-phase until two
    // low slot ticks follow the hold of the second outage
    set_requests(1'b1, 1'b1);
    wait_ticks(200);
    check(on_secondary, "request failed over");
    lost_ref_outage();
    set_requests(1'b0, 1'b0);
    slots = 0;
    while (slots < 1) begin
      @(posedge clk_sys);
      #1ps;
      check(!reload_req, "no re-phase in the first hold");
      if (tick_if.tick && tick_if.bundle.valid && tick_if.bundle.slot) slots++;
    end
    ref_reset_reseed(400.0);
    slots = 0;
    seen  = 1'b0;
    while (!seen && slots < expected + LOW_SLOT_TICKS + 2) begin
      @(posedge clk_sys);
      #1ps;
      if (tick_if.tick && tick_if.bundle.valid && tick_if.bundle.slot) slots++;
      if (reload_req) seen = 1'b1;
    end
    $display("held request over a second outage: re-phase after %0d valid slot ticks", slots);
    check(seen && slots == expected + LOW_SLOT_TICKS, $sformatf(
          "re-phase after %0d valid slot ticks, expected %0d", slots, expected + LOW_SLOT_TICKS));

    // on the primary the held request meets the held distrust: both_bad for the whole hold
    // after the second outage, and no switch when both end together
    reset_dut();
    set_distrust(1'b1, 1'b0);
    @(negedge clk_sys);
    fo_req_drv <= 1'b1;
    wait_ticks(40);
    check(both_bad && !on_secondary, "request against a distrusted secondary");
    ref_reset_reseed(400.0);
    set_distrust(1'b0, 1'b0);
    @(negedge clk_sys);
    fo_req_drv <= 1'b0;
    primary_for_slots(1, "held request against the held distrust");
    lost_ref_outage();
    slots = 0;
    bad   = 0;
    while (slots < expected) begin
      @(posedge clk_sys);
      #1ps;
      check(!on_secondary, "held request kept on the primary");
      if (both_bad) bad++;
      if (tick_if.tick && tick_if.bundle.valid && tick_if.bundle.slot) slots++;
    end
    wait_sys(4);
    $display("held request and distrust after a second outage: both_bad %0d cycles", bad);
    check(!both_bad && !on_secondary, "both held levels end together on the primary");
    wait_ticks(64);
    check(!on_secondary, "no switch after the hold");
    set_slow_win(cfg_reset().det_slow_win);
  endtask

  // Holdover corrections next to other events. corr_start puts the first corrected value
  // into the bundle of tick corr_from_k, and the monitor notes what the output does until
  // corr_finish. The correction must be taken up in the cycle after the first load of a tick
  // at or past corr_from_k, which is the first load of a corrected value.
  localparam int unsigned CORR_LEAD_TICKS = 20;
  localparam int unsigned CORR_WATCH_CYCLES = 600;
  localparam real CORR_STEP_LIMIT_NS = 40.0;

  bit              corr_watch = 1'b0;
  int              corr_applies;
  int              corr_holds;
  time_t           corr_worst;
  bit              corr_tick_seen;
  bit              corr_tick_loaded;
  longint unsigned corr_tick_at;
  bit              corr_load_seen;
  longint unsigned corr_load_at;
  longint unsigned corr_apply_at;
  bit              corr_stalled;
  time_t           corr_worst_valid;
  longint unsigned corr_start_at;
  longint          corr_first_tick;
  time_t           corr_offset_start;
  bit              corr_offset_start_known;

  // Other events of the watch: the first tick with a bundle request, the select edges and
  // the reloads
  bit              corr_request_seen;
  tick_num_t       corr_request_tick;
  longint unsigned corr_request_at;
  longint unsigned corr_select_at;
  int              corr_reloads;
  tick_num_t       corr_reload_tick;
  logic            corr_on_secondary_q;

  always @(posedge clk_sys) begin
    if (corr_watch && rst_n) begin
      bit at_or_past;
      at_or_past = tick_num_t'(tick_if.tick_num - tick_num_t'(corr_first_tick)) < 8'd128;
      if (dut.int_corr_apply) begin
        corr_applies++;
        corr_apply_at = cycle;
      end
      if (tb_status.guard_hold) corr_holds++;
      if (prev_run && tb_time - prev_out > corr_worst) corr_worst = tb_time - prev_out;
      if (prev_run && prev_valid && tb_valid && tb_time - prev_out > corr_worst_valid) begin
        corr_worst_valid = tb_time - prev_out;
      end
      if (tick_if.tick && at_or_past && !corr_tick_seen) begin
        corr_tick_seen   = 1'b1;
        corr_tick_loaded = interp_loads_now();
        corr_tick_at     = cycle;
      end
      if (tick_if.tick && at_or_past && interp_loads_now() && !corr_load_seen) begin
        corr_load_seen = 1'b1;
        corr_load_at   = cycle;
      end
      if (tick_if.tick && tick_if.bundle.failover_req && !corr_request_seen) begin
        corr_request_seen = 1'b1;
        corr_request_tick = tick_if.tick_num;
        corr_request_at   = cycle;
      end
      if (on_secondary != corr_on_secondary_q) corr_select_at = cycle;
      if (reload_req) begin
        corr_reloads++;
        corr_reload_tick = tick_if.tick_num;
      end
    end
    corr_on_secondary_q = on_secondary;
  end

  task automatic corr_start(input time_t amount, input int lead_ticks = CORR_LEAD_TICKS);
    @(negedge clk_sys);
    corr_amount             = amount;
    corr_from_k             = ref_k + lead_ticks;
    corr_first_tick         = corr_from_k;
    corr_applies            = 0;
    corr_holds              = 0;
    corr_worst              = '0;
    corr_tick_seen          = 1'b0;
    corr_tick_loaded        = 1'b0;
    corr_load_seen          = 1'b0;
    corr_load_at            = 0;
    corr_apply_at           = 0;
    corr_stalled            = 1'b0;
    corr_worst_valid        = '0;
    corr_start_at           = cycle;
    corr_offset_start       = offset_now;
    corr_offset_start_known = offset_known;
    corr_request_seen       = 1'b0;
    corr_select_at          = 0;
    corr_reloads            = 0;
    decay_check_en          = 1'b0;
    corr_watch              = 1'b1;
  endtask

  // The interpolator must take the correction up once, at the right load, the output must
  // neither hold nor step by more than the limit, and with offset_takes the offset must have
  // moved by minus the correction, give or take the decay of the watch. The correction then
  // becomes part of the secondary's base. After a clk_sys stall the output is invalid for a
  // while and then jumps to its running value, so only steps between valid cycles count there.
  task automatic corr_finish(input string what, input bit offset_takes);
    longint unsigned elapsed;
    time_t change;
    time_t amount;
    time_t worst;
    amount = corr_amount + corr_next_amount;
    while (!corr_tick_seen) @(negedge clk_sys);
    repeat (CORR_WATCH_CYCLES) @(negedge clk_sys);
    corr_watch = 1'b0;
    elapsed = cycle - corr_start_at;
    change = offset_now - corr_offset_start;
    worst = corr_stalled ? corr_worst_valid : corr_worst;
    $display("%s: correction %0.1f ns, tick %0s, offset %0.3f -> %0.3f ns, largest step %0.3f ns",
             what, ns_of(amount), corr_tick_loaded ? "loaded" : "not loaded",
             ns_of(corr_offset_start), ns_of(offset_now), ns_of(worst));
    check(corr_applies == 1, $sformatf("%s: correction taken up %0d times", what, corr_applies));
    check(corr_load_seen && corr_apply_at == corr_load_at + 1, $sformatf(
          "%s: correction taken up in cycle %0d, first load of a corrected value in %0d", what,
          corr_apply_at, corr_load_at));
    check(corr_holds == 0, $sformatf("%s: output held for %0d cycles", what, corr_holds));
    check(ns_of(worst) <= CORR_STEP_LIMIT_NS, $sformatf(
          "%s: output stepped by %0.3f ns", what, ns_of(worst)));
    if (offset_takes) begin
      check(corr_offset_start_known && offset_known, {what, ": offset known around the correction"});
      check(abs_t(change + amount) <= time_t'(elapsed) * slew_step, $sformatf(
            "%s: offset moved by %0.3f ns for a correction of %0.1f ns", what, ns_of(change),
            ns_of(amount)));
    end
    corr_fold();
  endtask

  // With +sys_percent=160 the ticks come alternately four and five cycles apart, so about
  // every other tick is too soon for the interpolator to load, the one with the first
  // corrected value included
  task automatic run_corr_slow();
    int loaded;
    int too_soon;
    loaded   = 0;
    too_soon = 0;
    manual_switch(1'b1);
    wait_ticks(100);
    check(tb_status.on_secondary, "manual switch to the secondary");
    for (int i = 0; i < 12; i++) begin
      corr_start(corr_amount_list[i % 2], CORR_LEAD_TICKS + (i / 2) % 2);
      corr_finish("slow clk_sys", 1'b1);
      if (corr_tick_loaded) loaded++;
      else too_soon++;
    end
    $display("first corrected value: %0d ticks loaded, %0d too soon", loaded, too_soon);
    check(loaded >= 2 && too_soon >= 2, "first corrected value both loaded and too soon");
  endtask

  // Bundle request from the bundle of tick k on
  task automatic request_from_tick(input longint k);
    @(posedge clk_ref iff ref_k + 2 == k);
    fo_req_drv <= 1'b1;
  endtask

  task automatic wait_mode(input logic [2:0] mode);
    while (dut.u_ctrl.state.mode != mode) @(posedge clk_sys);
  endtask

  // A failover whose request comes in the bundle of the first corrected tick, of the tick
  // before it or of the tick after it: the switch and the correction meet in the output
  // stage at most once. The other request holds the re-phase off. Then a failback whose
  // gate opens in the cycle that loads the first corrected value must wait a cycle.
  task automatic run_corr_switch();
    for (int shift = -1; shift <= 1; shift++) begin
      string what;
      what = $sformatf("failover at the first corrected tick K%s", shift < 0 ? " - 1" : (shift > 0 ? " + 1" : ""));
      reset_dut();
      drift_primary(300);
      @(negedge clk_sys);
      failover_req_other = 1'b1;
      corr_start(corr_amount_list[(shift + 1) % 2]);
      request_from_tick(corr_from_k + shift);
      corr_finish(what, 1'b0);
      check(corr_tick_loaded, {what, ": first corrected value loaded"});
      check(corr_request_seen && corr_request_tick == tick_num_t'(corr_first_tick + shift), $sformatf(
            "%s: request seen at tick %0d", what, corr_request_tick));
      check(corr_select_at == corr_request_at + 1, {what, ": select moved in the cycle after the request"});
      if (shift == 0) check(corr_request_at == corr_tick_at, {what, ": request in the load cycle"});
      check(tb_status.on_secondary && tb_valid, {what, ": output on the secondary"});
    end

    reset_dut();
    manual_switch(1'b1);
    wait_mode(3'd5);
    corr_start(corr_amount_list[0]);
    do begin
      @(posedge clk_sys);
      #1ps;
    end while (!(from_gray(gray_sync) == tick_num_t'(corr_from_k) &&
                 tick_if.tick_num != tick_num_t'(corr_from_k)));
    manual_switch(1'b0);
    corr_finish("failback with the gate opening at the load", 1'b0);
    check(corr_tick_loaded, "failback: first corrected value loaded");
    check(corr_select_at == corr_tick_at + 2, $sformatf(
          "failback %0d cycles after the load of the first corrected value, expected 2",
          corr_select_at - corr_tick_at));
    check(!tb_status.on_secondary && tb_valid, "failback: output on the primary");
  endtask

  // Re-phases at the tick that carries the correction, at the first corrected tick and at
  // the tick after it, each from the lockout by an excursion seen one tick earlier. The
  // output stays on the secondary, so the offset takes each correction up.
  task automatic run_corr_rephase();
    manual_switch(1'b1);
    for (int shift = -1; shift <= 1; shift++) begin
      string what;
      what = $sformatf("re-phase at the first corrected tick K%s", shift < 0 ? " - 1" : (shift > 0 ? " + 1" : ""));
      wait_mode(3'd4);
      wait_ticks(20);
      corr_start(corr_amount_list[(shift + 1) % 2]);
      do begin
        @(posedge clk_sys);
        #1ps;
      end while (!(tick_if.tick && tick_if.tick_num == tick_num_t'(corr_from_k + shift - 1)));
      @(negedge clk_sys);
      excursion_tgl = !excursion_tgl;
      corr_finish(what, 1'b1);
      check(corr_tick_loaded, {what, ": first corrected value loaded"});
      check(corr_reloads == 1 && corr_reload_tick == tick_num_t'(corr_first_tick + shift), $sformatf(
            "%s: %0d reloads, at tick %0d for K = %0d", what, corr_reloads, corr_reload_tick,
            tick_num_t'(corr_first_tick)));
      check(tb_status.on_secondary && tb_valid, {what, ": output on the secondary"});
    end
  endtask

  // Stops clk_sys from the cycle that observes tick first - 1 until 5 ns after the clk_ref
  // edge of tick last + 1, so that clk_sys skips ticks first to last and observes last + 1
  task automatic skip_ticks(input longint first, input longint last);
    @(posedge clk_sys iff (tick_if.tick && tick_if.tick_num == tick_num_t'(first - 1)));
    corr_stalled = 1'b1;
    u_sys_osc.stop();
    @(posedge clk_ref iff ref_k == last);
    #5;
    u_sys_osc.start();
    @(posedge clk_sys iff tick_if.tick);
    check(tick_if.tick_num == tick_num_t'(last + 1) && tick_if.skipped, $sformatf(
          "tick %0d observed after skipping ticks %0d to %0d", tick_if.tick_num,
          tick_num_t'(first), tick_num_t'(last)));
  endtask

  // Corrections on the secondary whose ticks clk_sys skips. The tick that carries
  // hold_corr_valid is K - 1 and K holds the first corrected value. skip_first and skip_last
  // are the skipped ticks relative to K. With a second correction, it comes one tick after
  // the first, so a skip of K adds it to the waiting one.
  task automatic run_corr_skip(input int skip_first, input int skip_last, input bit second);
    string what;
    what = skip_first == skip_last ? "tick" : "ticks";
    for (int k = skip_first; k <= skip_last; k++) begin
      what = {what, k == skip_first ? " " : " and ", k < 0 ? $sformatf("K - %0d", -k) : "K"};
    end
    what = {what, " skipped"};
    if (second) what = {what, ", second correction at K + 1"};
    manual_switch(1'b1);
    wait_ticks(100);
    check(tb_status.on_secondary, "manual switch to the secondary");
    for (int i = 0; i < 4; i++) begin
      corr_start(corr_amount_list[i % 2], CORR_LEAD_TICKS + i % 2);
      if (second) begin
        corr_next_amount = time_t'(signed'(corr_amount_list[(i + 1) % 2]) >>> 1);
        corr_next_from_k = corr_from_k + 1;
      end
      skip_ticks(corr_from_k + skip_first, corr_from_k + skip_last);
      corr_finish(what, 1'b1);
      check(!corr_tick_loaded, {what, ": tick after the skip not loaded"});
      check(tb_status.on_secondary && tb_valid, {what, ": output on the secondary"});
    end
  endtask

  initial begin
    int sys_percent;
    corr_amount_list[0] = 100 * NS;
    corr_amount_list[1] = -(time_t'(60) * NS);
    if (!$value$plusargs("test=%s", test_name)) test_name = "interp";
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    if ($test$plusargs("sys_fast")) sys_period = SYS_PERIOD_NS * 0.97;
    if ($test$plusargs("sys_slow")) sys_period = SYS_PERIOD_NS * 1.03;
    if ($value$plusargs("sys_percent=%d", sys_percent)) sys_period = SYS_PERIOD_NS * sys_percent / 100.0;
    // after the oscillator has taken its own defaults at time 0
    #1ps;
    u_sys_osc.set_period(sys_period);
    wait_sys(40);
    @(negedge clk_sys);
    rst_n = 1'b1;
    wait_ticks(8);
    case (test_name)
      "interp": run_interp();
      "switch": run_switch();
      "decay_clamp": run_decay_clamp();
      "rephase": run_rephase();
      "refreset": run_refreset();
      "skipped": run_skipped();
      "stall_reset": run_stall_reset();
      "short_stall": run_short_stall();
      "switch_phase": run_switch_phase();
      "wrap": run_wrap();
      "gap_clip": run_gap_clip();
      "reset_request": run_reset_request();
      "late_primary": begin
        pri_late_first = 1'b1;
        run_reset_request();
      end
      "latency_lower": run_latency_lower();
      "distrust_request": run_distrust_request();
      "distrust_manual": run_distrust_manual();
      "distrust_failback": run_distrust_failback();
      "distrust_both": run_distrust_both();
      "distrust_refreset": run_distrust_refreset();
      "nested_distrust": run_nested_distrust();
      "nested_request": run_nested_request();
      "corr_slow": run_corr_slow();
      "corr_switch": run_corr_switch();
      "corr_rephase": run_corr_rephase();
      "corr_skip": run_corr_skip(-1, -1, 1'b0);
      "corr_skip_next": run_corr_skip(0, 0, 1'b0);
      "corr_skip_two": run_corr_skip(-1, 0, 1'b0);
      "corr_pair": run_corr_skip(0, 0, 1'b1);
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
    check(mismatch_cycles == 0, $sformatf(
          "lockstep copy of the controller mismatched in %0d cycles", mismatch_cycles));
    $display("src_stale checked in %0d stale and %0d fresh cycles", stale_flag_high, stale_flag_low);
    if (test_name == "skipped" || test_name == "stall_reset") begin
      check(stale_flag_high > 100, "src_stale seen high");
    end
    $display("%0d checks, %0d errors", checks, errors);
    if (checks == 0 || errors != 0) begin
      $display("TEST FAILED: %s", test_name);
      $fatal(1, "failed");
    end
    $display("TEST PASSED: failover %s", test_name);
    $finish;
  end

endmodule

// Reference model of the network checks, the vote and the admission of the network source
package wtb_model_net_pkg;
  import wtb_model_pkg::*;

  typedef enum int {
    ADM_OFF      = 0,
    ADM_QUALIFY  = 1,
    ADM_ADMITTED = 2,
    ADM_EXCLUDED = 3
  } admission_e;

  typedef enum int {
    BLAME_NONE,
    BLAME_PENDING,
    BLAME_PRIMARY,
    BLAME_REFERENCE
  } blame_e;

  // Floors of the band evidence in ns: the rate change and the phase of a series, and the
  // common rate change of both
  localparam int BAND_FLOOR_NS = 14;
  localparam int BAND_COMMON_NS = 16;
  // clk_sys count quantization and rounding in the common rate change
  localparam int BAND_COMMON_SLACK_NS = 6;

  // Values of one evaluation for the band decision: fast, slow and phase of NR and PN
  typedef struct {
    int  nr[3];
    int  pn[3];
    bit  admitted_before;
    bit  admitted_after;
    bit  move;
    bit  move_unsure;
  } band_values_t;

  // One way a band episode may be decided: the blame and the ticks in which its fault rises
  typedef struct {
    blame_e blame;
    longint first;
    longint last;
    string  how;
  } band_outcome_t;

  // A band episode, from the pair that raised the band level to the pair that cleared it
  typedef struct {
    longint        rise_pair;
    longint        fall_pair;
    band_outcome_t outcomes[$];
    bit            waiting;
    bit            waiting_sure;
    longint        moved_tick;
  } band_episode_t;

  localparam int NET_DEV_LIMIT = (1 << 24) - 1;
  // faults 26 (reference outlier), 27 (network outlier) and 28 (network lost)
  localparam int VOTE_FAULT_FIRST = 26;
  localparam logic [63:0] VOTE_FAULTS = 64'h1C00_0000;
  localparam int KIND_BAND = 3;

  // Ticks after a slot boundary in which the design may still be evaluating it
  localparam int EVAL_SETTLE_TICKS = 26;
  // Ticks for the synchronizers of the network pins and the lost check
  localparam int PIN_SETTLE_TICKS = 8;

  // One side of the network checks (NR or PN), in ns, on the detector's windows and N-of-M
  class wtb_net_check_model extends wtb_det_model;
    // evaluations left in which a confirmation may differ from the design
    int unsure_evaluations;
    // per kind: evaluations over ON or under OFF by more than the tolerance, and a value near a
    // threshold since the last evaluation that decided the confirmation for sure
    bit clear_over[3][$];
    bit clear_calm[3][$];
    bit kind_unsure[3];

    function void load_net_config(logic [31:0] cfg[CFG_WORDS]);
      load_config(cfg);
      fast_on   = int'(cfg[cfg_index(A_NET_FAST_THR)][15:0]);
      fast_off  = int'(cfg[cfg_index(A_NET_FAST_THR)][31:16]);
      slow_on   = int'(cfg[cfg_index(A_NET_SLOW_THR)][15:0]);
      slow_off  = int'(cfg[cfg_index(A_NET_SLOW_THR)][31:16]);
      phase_on  = int'(cfg[cfg_index(A_NET_PHASE_THR)][15:0]);
      phase_off = int'(cfg[cfg_index(A_NET_PHASE_THR)][31:16]);
      leak      = longint'(cfg[cfg_index(A_NET_PHASE_LEAK)][15:0]);
    endfunction

    function void restart();
      reset();
      fast_calm.delete();
      slow_calm.delete();
      phase_calm.delete();
      unsure_evaluations = 0;
      for (int k = 0; k < 3; k++) begin
        clear_over[k].delete();
        clear_calm[k].delete();
        kind_unsure[k] = 1'b0;
      end
    endfunction

    // A marginal evaluation leaves the confirmation unsure for the depth of the histories
    function void evaluate_ns(int dev, int slot_number, int tolerance);
      int marginal_before;
      marginal_before = marginal;
      judge_deviation(dev, slot_number, tolerance);
      check_margin(phase_value(), phase_on, phase_off, 2 * tolerance);
      if (marginal != marginal_before) unsure_evaluations = 17;
      else if (unsure_evaluations > 0) unsure_evaluations--;
      for (int k = 0; k < 3; k++) begin
        int margin;
        int magnitude;
        margin = (k == 2) ? 2 * tolerance : tolerance;
        magnitude = abs_of(value(k));
        clear_over[k].push_back(magnitude > on_threshold(k) + margin);
        clear_calm[k].push_back(magnitude < off_threshold(k) - margin);
        while (clear_over[k].size() > 16) void'(clear_over[k].pop_front());
        while (clear_calm[k].size() > 16) void'(clear_calm[k].pop_front());
        if (abs_of(magnitude - on_threshold(k)) <= margin || abs_of(magnitude - off_threshold(k)) <= margin)
          kind_unsure[k] = 1'b1;
        else if (surely_confirmed(k) || surely_clear(k))
          kind_unsure[k] = 1'b0;
      end
    endfunction

    function void n_of_m(int kind, output int n, output int m);
      case (kind)
        0: begin n = fast_n; m = fast_m; end
        1: begin n = slow_n; m = slow_m; end
        default: begin n = phase_n; m = phase_m; end
      endcase
    endfunction

    // Clear evaluations among the last M of a kind. N of them over, or all M calm, decide the
    // confirmation of the design whatever it held before.
    function bit surely_decided(int kind, bit over);
      int n;
      int m;
      int count;
      int depth;
      n_of_m(kind, n, m);
      depth = clear_over[kind].size();
      count = 0;
      for (int i = 0; i < m && i < depth; i++)
        count += over ? clear_over[kind][depth-1-i] : clear_calm[kind][depth-1-i];
      return over ? confirmed(kind) && count >= n : !confirmed(kind) && count >= m;
    endfunction

    function bit surely_confirmed(int kind);
      return surely_decided(kind, 1'b1);
    endfunction

    function bit surely_clear(int kind);
      return surely_decided(kind, 1'b0);
    endfunction

    function void make_unsure();
      unsure_evaluations = 17;
      for (int k = 0; k < 3; k++) kind_unsure[k] = 1'b1;
    endfunction

    function bit maybe_confirmed(int kind);
      if (surely_clear(kind)) return 1'b0;
      return confirmed(kind) || kind_unsure[kind];
    endfunction

    function bit maybe_clear(int kind);
      if (surely_confirmed(kind)) return 1'b0;
      return !confirmed(kind) || kind_unsure[kind];
    endfunction

    function int phase_value();
      return int'(phase_sum >>> 8);
    endfunction

    function int value(int kind);
      case (kind)
        0: return fast_value;
        1: return slow_value;
        default: return phase_value();
      endcase
    endfunction

    function int on_threshold(int kind);
      case (kind)
        0: return fast_on;
        1: return slow_on;
        default: return phase_on;
      endcase
    endfunction

    function int off_threshold(int kind);
      case (kind)
        0: return fast_off;
        1: return slow_off;
        default: return phase_off;
      endcase
    endfunction

    function bit confirmed(int kind);
      case (kind)
        0: return fast_fault;
        1: return slow_fault;
        default: return phase_fault;
      endcase
    endfunction

    function bit any_over();
      return last_over[0] || last_over[1] || last_over[2];
    endfunction
  endclass

  class wtb_net_model;
    wtb_model model;
    bit       en_net;
    wtb_net_check_model nr;
    wtb_net_check_model pn;

    admission_e state;
    // A rollback that the register model could not place may have loaded another set. The
    // state is then taken from the next settled NET_STATUS read and judged again from there.
    bit         state_lost;
    int         resyncs;
    int         qualify_count;
    // the first counted evaluation of qualify is known only to one evaluation
    bit         qualify_ambiguous;
    bit         restart_held;
    bit         first_slot;
    bit         load_changed_slot;
    logic [31:0] sec_fraction;
    logic [31:0] pri_fraction;
    logic [31:0] cfg_used[CFG_WORDS];
    int         load_serial_seen;
    int         values_unsure_evaluations;
    int         evaluations;

    // episodes of fast, slow, phase and band
    bit         episode_open[4];
    blame_e     blame[4];
    bit         blame_sure[4];
    longint     decided_tick[4];
    bit         det_level[3];
    int         level_age[3];

    // network pins as clk_ref sees them
    bit         pin_valid;
    bit         pin_running;
    bit         pin_reset;
    bit         net_side_reset;
    longint     pin_change_tick;
    bit         slot_event;
    bit         event_at_boundary;
    bit         missing_last;
    bit         valid_fell_excluded;
    // after a reload of the admission state, a lost clk_net and a missing sample are no network
    // event until this tick, past the second evaluation
    longint     reload_grace_until;
    realtime    last_edge_time;

    // faults and counts
    bit         lost_level;
    int         primary_blames;
    int         reference_blames;
    int         moved_blames;
    // evaluation tick of the last sure move and the kinds it took to the primary
    longint     move_tick;
    logic [2:0] move_kinds;
    int         network_blames;
    int         losses_sure;
    int         losses_possible;
    bit         status_possible[3];
    int         fault_clears_seen;

    // windows in which the model does not judge the design
    longint     state_unsure_until;
    longint     eval_unsure_until;
    longint     episode_unsure_until;

    // output select, clk_sys
    bit         select_before;
    int         select_moves_while_distrusted;

    // band episodes, fed by the testbench from its polls of the band level at every pair
    bit            band_level;
    band_episode_t band_episodes[$];
    band_values_t  eval_values[longint];
    real           net_period_ns;
    real           net_period_before_ns;
    longint        net_period_tick;

    longint     last_tick;
    real        tolerance_ns;
    real        boundary_net_ns;
    bit         have_boundary;
    bit         trace;
    int         checks;
    int         errors;

    function new(wtb_model handle, bit net = 1'b1);
      model = handle;
      en_net = net;
      nr = new();
      pn = new();
      trace = $test$plusargs("net_trace");
      tolerance_ns = 0.0;
      net_period_ns = 0.0;
      net_period_before_ns = 0.0;
      net_period_tick = 0;
      band_level = 1'b0;
      checks = 0;
      errors = 0;
      select_before = 1'b0;
      select_moves_while_distrusted = 0;
      pin_valid = 1'b1;
      pin_running = 1'b1;
      pin_reset = 1'b0;
      net_side_reset = 1'b0;
      pin_change_tick = 0;
      last_tick = 0;
      last_edge_time = 0.0;
      state_lost = 1'b0;
      resyncs = 0;
      model.net_model_attached = en_net;
      if (en_net) model.told_causes |= VOTE_FAULTS;
      ref_reset();
      state = model.net_enabled() ? ADM_QUALIFY : ADM_OFF;
      publish();
    endfunction

    function void fail(string message);
      errors++;
      $display("NET MODEL ERROR: tick %0d: %s", model.tick, message);
    endfunction

    function void note(string message);
      if (trace) $display("net model: tick %0d: %s", model.tick, message);
    endfunction

    function void expect_true(bit condition, string message);
      checks++;
      if (!condition) fail(message);
    endfunction

    // One sample period of noise at each end of a window, and the phase sum takes a few of them
    // The windows still hold samples of a longer period, so the tolerance never shrinks
    function void set_clk_net_period(real period_ns);
      net_period_before_ns = (net_period_ns > net_period_before_ns) ? net_period_ns : net_period_before_ns;
      net_period_ns = period_ns;
      net_period_tick = model.tick;
      if (2.0 * period_ns + 3.0 > tolerance_ns) tolerance_ns = 2.0 * period_ns + 3.0;
    endfunction

    function int tolerance();
      return int'(tolerance_ns);
    endfunction

    // clk_ref reset: the vote, the checks and the counts start again, and the admission state
    // returns from the kept copy with the first reload
    function void ref_reset();
      nr.restart();
      pn.restart();
      cfg_used = model.active;
      nr.load_net_config(cfg_used);
      pn.load_net_config(cfg_used);
      load_serial_seen = model.load_serial;
      qualify_count = 0;
      qualify_ambiguous = 1'b1;
      restart_held = 1'b0;
      first_slot = 1'b1;
      load_changed_slot = 1'b0;
      sec_fraction = '0;
      pri_fraction = '0;
      values_unsure_evaluations = 0;
      evaluations = 0;
      for (int k = 0; k < 4; k++) begin
        episode_open[k] = 1'b0;
        blame[k] = BLAME_NONE;
        blame_sure[k] = 1'b1;
        decided_tick[k] = -1;
      end
      for (int k = 0; k < 3; k++) begin
        det_level[k] = 1'b0;
        level_age[k] = 0;
      end
      missing_last = 1'b0;
      slot_event = 1'b0;
      event_at_boundary = 1'b0;
      valid_fell_excluded = 1'b0;
      lost_level = 1'b0;
      primary_blames = 0;
      reference_blames = 0;
      moved_blames = 0;
      move_tick = -1;
      move_kinds = '0;
      network_blames = 0;
      losses_sure = 0;
      losses_possible = 0;
      for (int f = 0; f < 3; f++) status_possible[f] = 1'b0;
      fault_clears_seen = model.fault_lo_clears;
      have_boundary = 1'b0;
      // reload at tick 1, evaluations at 1,024 + 12 and 2,048 + 12
      reload_grace_until = 2 * SLOT_TICKS + EVAL_SETTLE_TICKS;
      if (state != ADM_OFF && !model.net_enabled()) state = ADM_OFF;
      else if (state == ADM_OFF && model.net_enabled()) state = ADM_QUALIFY;
      state_unsure_until = model.tick + 4 * SLOT_TICKS;
      eval_unsure_until = model.tick + 4 * SLOT_TICKS;
      episode_unsure_until = model.tick + 2 * SLOT_TICKS;
    endfunction

    function bit event_now();
      return !pin_valid || !pin_running || pin_reset || net_side_reset;
    endfunction

    function bit in_reload_grace();
      return model.tick < reload_grace_until;
    endfunction

    // a lost clk_net right after a reload is no network event
    function bit network_event();
      return !pin_valid || pin_reset || net_side_reset || (!pin_running && !in_reload_grace());
    endfunction

    // clk_ref stalled and was declared lost: it reloads the state at the first snapshot after the
    // restart, and the grace runs to the second evaluation after that. A reload close to an
    // evaluation leaves the grace known to one slot.
    function void stall_reload();
      longint reload_tick;
      longint first_boundary;
      reload_tick = (model.tick + 15) / 16 * 16 + 4;
      first_boundary = (reload_tick - 12 + SLOT_TICKS - 1) / SLOT_TICKS * SLOT_TICKS;
      if (first_boundary + 12 <= reload_tick) first_boundary += SLOT_TICKS;
      reload_grace_until = first_boundary + SLOT_TICKS + EVAL_SETTLE_TICKS;
      if (first_boundary + 12 - reload_tick < 24) begin
        reload_grace_until += SLOT_TICKS;
        state_unsure_until = max_tick(state_unsure_until, reload_grace_until + EVAL_SETTLE_TICKS);
        eval_unsure_until = max_tick(eval_unsure_until, reload_grace_until + EVAL_SETTLE_TICKS);
      end
      // the stall and the reload leave the slot out of NR, and a reload past the boundary the next one too
      slot_event = 1'b1;
      if (reload_tick / SLOT_TICKS != model.tick / SLOT_TICKS)
        values_unsure_evaluations = (1 << (nr.slow_window - 10)) + 2;
      note($sformatf("clk_ref stall: reload grace to tick %0d", reload_grace_until));
    endfunction

    function void enter_qualify(string why);
      if (state != ADM_QUALIFY) note($sformatf("qualify (%s)", why));
      state = ADM_QUALIFY;
      qualify_count = 0;
      nr.restart();
      pn.restart();
      first_slot = 1'b1;
    endfunction

    // Pins at every clk_ref edge outside the clk_ref reset, after the register model's edge
    function void ref_edge(bit valid, bit running, bit reset_pin);
      bit event_before;
      bit lost_before;
      if (!en_net) return;
      if (model.tick < last_tick) ref_reset();
      else if (last_edge_time > 0.0 && $realtime - last_edge_time > 6 * REF_PERIOD_NS && model.ref_lost) stall_reload();
      last_tick = model.tick;
      last_edge_time = $realtime;
      event_before = network_event();
      if (state == ADM_EXCLUDED && pin_valid && !valid) valid_fell_excluded = 1'b1;
      if (valid != pin_valid || running != pin_running || reset_pin != pin_reset) begin
        pin_change_tick = model.tick;
        state_unsure_until = max_tick(state_unsure_until, model.tick + PIN_SETTLE_TICKS);
        if (model.tick % SLOT_TICKS > SLOT_TICKS - PIN_SETTLE_TICKS ||
            model.tick % SLOT_TICKS < EVAL_SETTLE_TICKS)
          event_at_boundary = 1'b1;
      end
      if (state == ADM_EXCLUDED && valid_fell_excluded && !pin_valid && valid) begin
        valid_fell_excluded = 1'b0;
        enter_qualify("net_valid fell and rose while excluded");
      end
      pin_valid = valid;
      pin_running = running;
      pin_reset = reset_pin;
      // the clk_net side leaves its reset only on clk_net edges
      if (reset_pin) net_side_reset = 1'b1;
      else if (running) net_side_reset = 1'b0;

      if (event_now()) slot_event = 1'b1;
      // the end of the grace with clk_net still lost is known to a few ticks
      if (!pin_running && state != ADM_OFF && model.tick + EVAL_SETTLE_TICKS >= reload_grace_until &&
          model.tick < reload_grace_until + EVAL_SETTLE_TICKS) begin
        state_unsure_until = max_tick(state_unsure_until, reload_grace_until + EVAL_SETTLE_TICKS);
        status_possible[2] = 1'b1;
      end
      if (!pin_running && state != ADM_OFF && in_reload_grace()) status_possible[2] = 1'b1;

      if (network_event()) begin
        if (state == ADM_QUALIFY || state == ADM_ADMITTED) begin
          if (!restart_held || state == ADM_ADMITTED) enter_qualify("network event");
          restart_held = 1'b1;
        end
      end else if (event_before) begin
        restart_held = 1'b0;
        qualify_ambiguous = 1'b1;
      end

      lost_before = lost_level;
      lost_level = state != ADM_OFF && (network_event() || missing_last);
      if (lost_level && !lost_before) begin
        losses_possible++;
        if (model.tick > pin_change_tick + PIN_SETTLE_TICKS || event_before == network_event()) losses_sure++;
        status_possible[2] = 1'b1;
      end

      take_loads();
      take_fault_clears();
      if (model.rollback_unknown && !state_lost) begin
        note("state lost to a rollback the register model could not place");
        state_lost = 1'b1;
      end
      publish();
    endfunction

    function void resync(logic [1:0] seen);
      resyncs++;
      note($sformatf("state taken from NET_STATUS: %s", admission_e'(seen)));
      state_lost = 1'b0;
      state = admission_e'(seen);
      qualify_count = 0;
      qualify_ambiguous = 1'b1;
      nr.make_unsure();
      pn.make_unsure();
      values_unsure_evaluations = (1 << (nr.slow_window - 10)) + 2;
      state_unsure_until = max_tick(state_unsure_until, model.tick + longint'(SLOT_TICKS) * values_unsure_evaluations);
    endfunction

    static function longint max_tick(longint a, longint b);
      return (a > b) ? a : b;
    endfunction

    // The set that loads at this slot boundary, if any. A commit at the tick of a rollback loads
    // after it.
    function bit load_at_boundary(output logic [31:0] loading[CFG_WORDS]);
      if (model.commit_pending && model.commit_boundary == model.tick) begin
        loading = model.shadow;
        return 1'b1;
      end
      if (model.rollback_pending && model.rollback_tick == model.tick) begin
        loading = model.lkg;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit changes_deviation(logic [31:0] loading[CFG_WORDS]);
      if (loading[cfg_index(A_NET_CTRL)][31:16] != model.active[cfg_index(A_NET_CTRL)][31:16]) return 1'b1;
      for (int i = 0; i < 4; i++)
        if (loading[cfg_index(A_PRI_INC_LO)+i] != model.active[cfg_index(A_PRI_INC_LO)+i]) return 1'b1;
      return 1'b0;
    endfunction

    // A load of the active set, taken one tick after its slot boundary as the register model does
    function void take_loads();
      bit enable;
      bit changed;
      if (model.load_serial == load_serial_seen) return;
      load_serial_seen = model.load_serial;
      enable = model.net_enabled();
      changed = model.active[cfg_index(A_NET_CTRL)][31:16] != cfg_used[cfg_index(A_NET_CTRL)][31:16];
      for (int i = 0; i < 4; i++)
        if (model.active[cfg_index(A_PRI_INC_LO)+i] != cfg_used[cfg_index(A_PRI_INC_LO)+i]) changed = 1'b1;
      if (changed) values_unsure_evaluations = (1 << (nr.slow_window - 10)) + 2;
      cfg_used = model.active;
      nr.load_net_config(cfg_used);
      pn.load_net_config(cfg_used);
      if (!enable) begin
        if (state != ADM_OFF) note("off by a load");
        state = ADM_OFF;
        nr.restart();
        pn.restart();
        restart_held = 1'b0;
      end else if (state == ADM_OFF) begin
        enter_qualify("enabled by a load");
        restart_held = network_event();
      end else if (state == ADM_EXCLUDED && cfg_used[cfg_index(A_NET_CTRL)][1]) begin
        enter_qualify("re-armed");
        restart_held = network_event();
      end
    endfunction

    // Status bits set by a fault level since the last W1C that the level allowed
    function void take_fault_clears();
      if (model.fault_lo_clears == fault_clears_seen) return;
      fault_clears_seen = model.fault_lo_clears;
      for (int f = 0; f < 3; f++)
        if (model.fault_lo_last_clear[VOTE_FAULT_FIRST+f] && !level_of(f) && !level_unsure(f))
          status_possible[f] = 1'b0;
    endfunction

    function bit ref_outlier();
      for (int k = 0; k < 4; k++) if (episode_open[k] && blame[k] == BLAME_REFERENCE) return 1'b1;
      return 1'b0;
    endfunction

    function bit primary_blamed();
      for (int k = 0; k < 4; k++) if (episode_open[k] && blame[k] == BLAME_PRIMARY) return 1'b1;
      return 1'b0;
    endfunction

    function bit level_of(int index);
      case (index)
        0: return ref_outlier();
        1: return state == ADM_EXCLUDED;
        default: return lost_level;
      endcase
    endfunction

    function bit level_unsure(int index);
      if (model.tick < state_unsure_until || state_lost) return 1'b1;
      if (index == 0) return model.tick < episode_unsure_until || !blames_sure();
      return model.tick < eval_unsure_until && index == 2;
    endfunction

    function bit blames_sure();
      for (int k = 0; k < 3; k++) if (episode_open[k] && !blame_sure[k]) return 1'b0;
      return 1'b1;
    endfunction

    // Slot boundary: the detector model has judged the slot. net_now_ns is the PTP time at the
    // clk_ref edge of the boundary tick, measured the clk_sys count of the slot.
    function void slot_boundary(real net_now_ns, int measured, bit det_excluded, int slot_number);
      longint    elapsed;
      logic [63:0] product;
      longint    nr_dev;
      longint    pn_dev;
      bit        excluded;
      bit        pn_excluded;
      bit        rise[3];
      bit        fall[3];
      bit        now_level[3];
      bit        evaluated;
      bit        move;
      bit        move_unsure;
      admission_e state_before;
      if (!en_net) return;
      elapsed = longint'(net_now_ns - boundary_net_ns);

      // products of the set used during the slot, fractions carried
      product = {32'h0, sec_fraction} + (64'(model.sec_inc()) << 10);
      sec_fraction = product[31:0];
      nr_dev = elapsed - longint'(product >> 32);
      product = {32'h0, pri_fraction} + 64'(model.pri_inc()) * 64'(measured);
      pri_fraction = product[31:0];
      pn_dev = longint'(product >> 32) - elapsed;
      if (nr_dev > NET_DEV_LIMIT) nr_dev = NET_DEV_LIMIT;
      if (nr_dev < -NET_DEV_LIMIT) nr_dev = -NET_DEV_LIMIT;
      if (pn_dev > NET_DEV_LIMIT) pn_dev = NET_DEV_LIMIT;
      if (pn_dev < -NET_DEV_LIMIT) pn_dev = -NET_DEV_LIMIT;

      begin
        logic [31:0] loading[CFG_WORDS];
        load_changed_slot = load_at_boundary(loading) && changes_deviation(loading);
      end
      // NR does not involve clk_sys, so only PN leaves out the slots the detector leaves out
      excluded = slot_event || first_slot || !have_boundary || load_changed_slot;
      pn_excluded = excluded || det_excluded;
      boundary_net_ns = net_now_ns;
      have_boundary = 1'b1;
      missing_last = (!pin_running || pin_reset || net_side_reset) && model.tick + 12 >= reload_grace_until;
      if (event_at_boundary) begin
        eval_unsure_until = model.tick + SLOT_TICKS + EVAL_SETTLE_TICKS;
        state_unsure_until = max_tick(state_unsure_until, model.tick + 2 * SLOT_TICKS);
      end
      state_before = state;
      now_level[0] = model.det.fast_fault;
      now_level[1] = model.det.slow_fault;
      now_level[2] = model.det.phase_fault;
      for (int k = 0; k < 3; k++) begin
        rise[k] = now_level[k] && !det_level[k];
        fall[k] = !now_level[k] && det_level[k];
        det_level[k] = now_level[k];
        level_age[k] = (rise[k] || fall[k]) ? 0 : level_age[k] + 1;
      end

      // checks
      evaluated = state != ADM_OFF && !restart_held;
      move = 1'b0;
      move_unsure = 1'b0;
      if (evaluated) begin
        evaluations++;
        nr.evaluate_ns(excluded ? 0 : int'(nr_dev), slot_number, tolerance());
        pn.evaluate_ns(pn_excluded ? 0 : int'(pn_dev), slot_number, tolerance());
        if (values_unsure_evaluations > 0) values_unsure_evaluations--;
        first_slot = 1'b0;
        move_evidence(state_before, move, move_unsure);
        keep_band_values(state_before, move, move_unsure);
        note($sformatf("slot %0d%s nr %0d pn %0d, fast %0d/%0d slow %0d/%0d phase %0d/%0d, conf nr %b%b%b pn %b%b%b",
                       slot_number, excluded ? " excluded" : "", nr_dev, pn_dev, nr.fast_value, pn.fast_value,
                       nr.slow_value, pn.slow_value, nr.phase_value(), pn.phase_value(), nr.phase_fault,
                       nr.slow_fault, nr.fast_fault, pn.phase_fault, pn.slow_fault, pn.fast_fault));
      end
      slot_event = event_now();
      event_at_boundary = 1'b0;
      load_changed_slot = 1'b0;

      // detector episodes, decided with the state of before any load
      for (int k = 0; k < 3; k++) begin
        if (rise[k]) decide_detector_episode(k, state_before, move, move_unsure);
        if (fall[k]) begin
          // the fall and the move meet in the evaluation cycle, so the fault may rise for a cycle
          if (blame[k] == BLAME_REFERENCE && (move || move_unsure)) begin
            model.told_causes[3+k] = 1'b1;
            status_possible[0] = 1'b1;
          end
          episode_open[k] = 1'b0;
          blame[k] = BLAME_NONE;
          blame_sure[k] = 1'b1;
          episode_unsure_until = max_tick(episode_unsure_until, model.tick + EVAL_SETTLE_TICKS);
        end
      end
      if (move || move_unsure) move_reference_blames(move);

      // blame of the network source
      if (state == ADM_ADMITTED) begin
        for (int k = 0; k < 3; k++) begin
          if (nr.confirmed(k) && pn.confirmed(k) && !det_level[k]) begin
            note($sformatf("network blamed by kind %0d", k));
            state = ADM_EXCLUDED;
            valid_fell_excluded = 1'b0;
            network_blames++;
            status_possible[1] = 1'b1;
            // fault 27 is confirmed in the detector's cycle and can roll a commit back
            if (!checks_unsure() && !state_lost && model.tick >= state_unsure_until)
              model.schedule_confirmation(64'h1 << (VOTE_FAULT_FIRST + 1), model.tick + 17);
            break;
          end
        end
        if (checks_unsure() && network_blame_possible()) begin
          state_unsure_until = max_tick(state_unsure_until, model.tick + 2 * SLOT_TICKS);
          status_possible[1] = 1'b1;
        end
      end

      // qualify
      if (state == ADM_QUALIFY && !restart_held) begin
        if (nr.any_over() || pn.any_over()) qualify_count = 0;
        else if (!pn_excluded) qualify_count++;
        // a slot that only NR counts may count for qualify or not
        if (!excluded && pn_excluded) qualify_ambiguous = 1'b1;
        if (qualify_count >= (1 << (nr.slow_window - 10))) begin
          note("admitted");
          state = ADM_ADMITTED;
        end
        // a qualify count that may be one off leaves the state unsure around the admission
        if ((qualify_ambiguous || checks_unsure()) && qualify_count >= (1 << (nr.slow_window - 10)) - 1)
          state_unsure_until = max_tick(state_unsure_until, model.tick + 2 * SLOT_TICKS + EVAL_SETTLE_TICKS);
        if (state == ADM_ADMITTED) qualify_ambiguous = 1'b0;
      end
      eval_unsure_until = max_tick(eval_unsure_until, model.tick + EVAL_SETTLE_TICKS);
      if (state != state_before) begin
        state_unsure_until = max_tick(state_unsure_until, model.tick + EVAL_SETTLE_TICKS);
      end
      if (eval_values.exists(model.tick)) eval_values[model.tick].admitted_after = state == ADM_ADMITTED;
      publish();
    endfunction

    function bit checks_unsure();
      return nr.unsure_evaluations > 0 || pn.unsure_evaluations > 0 || values_unsure_evaluations > 0;
    endfunction

    function bit load_before_evaluation();
      logic [31:0] loading[CFG_WORDS];
      return load_at_boundary(loading);
    endfunction

    // Unsure checks leave the state unsure only where the design may have blamed the network:
    // both checks of a kind may be confirmed while the detector's level of that kind is low
    function bit network_blame_possible();
      if (values_unsure_evaluations > 0) return 1'b1;
      for (int k = 0; k < 3; k++)
        if (nr.maybe_confirmed(k) && pn.maybe_confirmed(k) && !det_level[k]) return 1'b1;
      return 1'b0;
    endfunction

    // Move of the reference blames: an evaluation in admitted at which some kind has its PN check
    // confirmed, its NR check clear and |PN| above |NR|. unsure is set where the state, a
    // confirmation or the two magnitudes leave the design free to go either way.
    function void move_evidence(admission_e state_at_evaluation, output bit move, output bit unsure);
      bit state_sure;
      move = 1'b0;
      unsure = 1'b0;
      state_sure = model.tick >= state_unsure_until && !state_lost && !load_before_evaluation();
      if (state_at_evaluation != ADM_ADMITTED && state_sure) return;
      for (int k = 0; k < 3; k++) begin
        int  nr_mag;
        int  pn_mag;
        bit  close;
        nr_mag = abs_of(nr.value(k));
        pn_mag = abs_of(pn.value(k));
        close = abs_of(pn_mag - nr_mag) <= 2 * tolerance();
        if (pn.surely_confirmed(k) && !nr.maybe_confirmed(k) && pn_mag > nr_mag && !close) move = 1'b1;
        else if (pn.maybe_confirmed(k) && nr.maybe_clear(k) && (pn_mag > nr_mag || close)) unsure = 1'b1;
      end
      if (values_unsure_evaluations > 0) unsure = 1'b1;
      if (state_at_evaluation != ADM_ADMITTED || !state_sure || values_unsure_evaluations > 0) begin
        unsure = unsure || move;
        move = 1'b0;
      end
      if (move) unsure = 1'b0;
    endfunction

    // Every open reference blame goes to the primary, once. Its own fault rises in the
    // evaluation cycle and is confirmed at the next edge, like a detector confirmation.
    // An episode decided in this cycle has taken a sure move in its decision already.
    function void move_reference_blames(bit sure);
      for (int k = 0; k < 3; k++) begin
        if (!episode_open[k] || blame[k] != BLAME_REFERENCE) continue;
        if (!sure) begin
          note($sformatf("episode %0d may move to the primary", k));
          blame_sure[k] = 1'b0;
          model.told_causes[3+k] = 1'b1;
          status_possible[0] = 1'b1;
          continue;
        end
        note($sformatf("episode %0d moves to the primary (nr %0d pn %0d)%s", k, nr.value(k), pn.value(k),
                       blame_sure[k] ? "" : ", unsure"));
        blame[k] = BLAME_PRIMARY;
        decided_tick[k] = model.tick;
        primary_blames++;
        moved_blames++;
        if (move_tick != model.tick) move_kinds = '0;
        move_tick = model.tick;
        move_kinds[k] = 1'b1;
        episode_unsure_until = max_tick(episode_unsure_until, model.tick + EVAL_SETTLE_TICKS);
        if (blame_sure[k]) model.schedule_confirmation(64'h1 << (3 + k), model.tick + 17);
        else model.told_causes[3+k] = 1'b1;
      end
      // band episodes are followed only where a test polls the band
      if (band_level && band_episodes.size() > 0 && band_episodes[$].fall_pair < 0 && !band_episodes[$].waiting)
        foreach (band_episodes[$].outcomes[i])
          if (band_episodes[$].outcomes[i].blame == BLAME_REFERENCE && band_episodes[$].moved_tick < 0) begin
            band_episodes[$].moved_tick = model.tick;
            note($sformatf("band episode of pair %0d %s to the primary", band_episodes[$].rise_pair,
                           sure ? "moves" : "may move"));
          end
    endfunction

    // Reference when admitted and |NR| is above |PN|, unless a move in the same cycle takes it to
    // the primary
    function void decide_detector_episode(int kind, admission_e state_at_rise, bit move, bit move_unsure);
      int nr_mag;
      int pn_mag;
      int off;
      bit reference;
      bit sure;
      nr_mag = abs_of(nr.value(kind));
      pn_mag = abs_of(pn.value(kind));
      off = nr.off_threshold(kind);
      reference = state_at_rise == ADM_ADMITTED && nr_mag > pn_mag;
      // Outside admitted the values do not take part, so a state known to be off or qualify
      // blames the primary for sure. The values stay unsure in off, where no evaluation counts
      // their uncertainty down. A load at this boundary lands before the rise, so the state of
      // the rise is the loaded one.
      sure = model.tick >= state_unsure_until && !state_lost && !load_before_evaluation() &&
          (state_at_rise != ADM_ADMITTED || !checks_unsure());
      if (state_at_rise == ADM_ADMITTED && abs_of(nr_mag - pn_mag) <= 2 * tolerance())
        sure = 1'b0;
      if (reference && move) reference = 1'b0;
      else if (reference && move_unsure) sure = 1'b0;
      episode_open[kind] = 1'b1;
      blame[kind] = reference ? BLAME_REFERENCE : BLAME_PRIMARY;
      blame_sure[kind] = sure;
      decided_tick[kind] = model.tick;
      if (reference) reference_blames++;
      else primary_blames++;
      episode_unsure_until = max_tick(episode_unsure_until, model.tick + EVAL_SETTLE_TICKS);
      note($sformatf("episode %0d blames the %s%s (nr %0d pn %0d off %0d)", kind,
                     reference ? "reference" : "primary", sure ? "" : ", unsure", nr.value(kind), pn.value(kind),
                     off));
      gate_confirmation(kind, reference, sure);
    endfunction

    // The register model scheduled the detector's confirmation at tick + 17. A reference blame
    // raises fault 26 instead; an unsure blame leaves both to the pins.
    function void gate_confirmation(int kind, bit reference, bit sure);
      longint due;
      due = model.tick + 17;
      if (!sure) begin
        if (model.confirm_due.exists(due)) model.confirm_due[due][3+kind] = 1'b0;
        model.told_causes[3+kind] = 1'b1;
        status_possible[0] = 1'b1;
        return;
      end
      if (!reference) return;
      if (model.confirm_due.exists(due)) model.confirm_due[due][3+kind] = 1'b0;
      status_possible[0] = 1'b1;
    endfunction

    static function int abs_of(int value);
      return (value < 0) ? -value : value;
    endfunction

    // Expected NET_STATUS and the care of each field, for the register scoreboard
    function void publish();
      logic [31:0] data;
      logic [31:0] care;
      bit pins_settled;
      bit eval_settled;
      if (!en_net) return;
      pins_settled = model.tick > pin_change_tick + PIN_SETTLE_TICKS;
      eval_settled = model.tick >= eval_unsure_until && model.tick % SLOT_TICKS < SLOT_TICKS - 4;
      data = '0;
      care = 32'hFFC0_0000;
      data[1:0] = 2'(state);
      if (model.tick >= state_unsure_until && eval_settled && !state_lost) care[1:0] = 2'b11;
      data[2] = pin_valid;
      // a clk_net reset holds the activity code, so it reads as lost too
      data[4] = pin_reset || net_side_reset;
      data[3] = !pin_running || data[4];
      if (pins_settled) care[4:2] = 3'b111;
      data[5] = ref_outlier();
      // a band episode the model cannot see may raise it, so only a predicted distrust is checked
      if (!level_unsure(0) && eval_settled) care[5] = data[5];
      data[7] = lost_level;
      if (pins_settled && eval_settled && model.tick >= state_unsure_until && !state_lost &&
          !(in_reload_grace() && !pin_running))
        care[7] = 1'b1;
      for (int k = 0; k < 3; k++) begin
        data[8+k] = episode_open[k];
        data[12+k] = episode_open[k] && blame[k] == BLAME_REFERENCE;
        // An episode is judged while its check is still over or long closed. The fall by
        // hysteresis of the detector model is left out, because it differed from the design.
        if (eval_settled && model.tick >= episode_unsure_until && level_age[k] >= 3 &&
            (!episode_open[k] || model.det.last_over[k])) begin
          care[8+k] = 1'b1;
          care[12+k] = blame_sure[k];
        end
        data[16+k] = nr.confirmed(k);
        data[19+k] = pn.confirmed(k);
        // the checks hold what they had when a load turned them off
        if (eval_settled && model.tick >= state_unsure_until && (state != ADM_OFF || !model.net_touched)) begin
          care[16+k] = nr.unsure_evaluations == 0 && values_unsure_evaluations == 0;
          care[19+k] = pn.unsure_evaluations == 0 && values_unsure_evaluations == 0;
        end
      end
      model.net_expect_data[0] = data;
      model.net_expect_care[0] = care;
      for (int i = 1; i < 9; i++) begin
        model.net_expect_data[i] = '0;
        model.net_expect_care[i] = '0;
      end
    endfunction

    // Checks of a ref-window read that need a tolerance or a bound, for the tests' reads
    function void check_read(logic [11:0] offset, logic [31:0] data);
      int index;
      int expected;
      bit settled;
      if (!en_net) return;
      note($sformatf("read %h = %h", offset, data));
      settled = model.tick >= eval_unsure_until && model.tick >= state_unsure_until && values_unsure_evaluations == 0 &&
          !state_lost;
      case (offset)
        A_NET_STATUS: begin
          check_status(data);
          if (state_lost && model.tick > pin_change_tick + PIN_SETTLE_TICKS && model.tick >= eval_unsure_until &&
              model.tick % SLOT_TICKS < SLOT_TICKS - 4)
            resync(data[1:0]);
        end
        A_NET_NR_FAST, A_NET_NR_SLOW, A_NET_NR_PHASE, A_NET_PN_FAST, A_NET_PN_SLOW, A_NET_PN_PHASE: begin
          index = int'((offset - A_NET_NR_FAST) >> 2);
          expected = (index < 3) ? nr.value(index) : pn.value(index - 3);
          if (settled && state != ADM_OFF && !restart_held)
            expect_true(abs_of(int'(data) - expected) <= tolerance() * (index % 3 == 2 ? 3 : 1),
                        $sformatf("%s reads %0d, model %0d, tolerance %0d", value_name(index), int'(data),
                                  expected, tolerance()));
        end
        A_VOTE_BLAMES: begin
          expect_true(int'(data[15:0]) >= saturated(primary_blames - unsure_blames()),
                      $sformatf("primary blames %0d, model at least %0d", data[15:0], primary_blames));
          expect_true(int'(data[31:16]) >= saturated(reference_blames - unsure_blames()),
                      $sformatf("reference blames %0d, model at least %0d", data[31:16], reference_blames));
        end
        A_VOTE_NET: begin
          if (settled)
            expect_true(int'(data[15:0]) == saturated(network_blames),
                        $sformatf("network blames %0d, model %0d", data[15:0], network_blames));
          expect_true(int'(data[31:16]) >= saturated(losses_sure) / 2 &&
                      int'(data[31:16]) <= saturated(losses_possible),
                      $sformatf("network losses %0d, model %0d to %0d", data[31:16], losses_sure, losses_possible));
        end
        A_FAULT_STATUS_LO: begin
          for (int f = 0; f < 3; f++) begin
            if (level_of(f) && !level_unsure(f) && model.tick > pin_change_tick + 2 * PIN_SETTLE_TICKS)
              expect_true(data[VOTE_FAULT_FIRST+f], $sformatf("fault %0d status low while its level is high",
                                                              VOTE_FAULT_FIRST + f));
            // fault 26 also comes from band episodes, which the model does not see
            if (f > 0 && !status_possible[f] && !level_unsure(f))
              expect_true(!data[VOTE_FAULT_FIRST+f], $sformatf("fault %0d status set without a rise",
                                                               VOTE_FAULT_FIRST + f));
          end
        end
        default: ;
      endcase
    endfunction

    function int unsure_blames();
      int count;
      count = 0;
      for (int k = 0; k < 3; k++) if (!blame_sure[k]) count++;
      return count;
    endfunction

    static function int saturated(int count);
      if (count < 0) return 0;
      return (count > 65535) ? 65535 : count;
    endfunction

    static function string value_name(int index);
      string names[6] = '{"NET_NR_FAST", "NET_NR_SLOW", "NET_NR_PHASE", "NET_PN_FAST", "NET_PN_SLOW", "NET_PN_PHASE"};
      return names[index];
    endfunction

    // Rules between the fields of one NET_STATUS read
    function void check_status(logic [31:0] data);
      logic [3:0] open;
      logic [3:0] blamed_reference;
      open = data[11:8];
      blamed_reference = data[15:12];
      expect_true((blamed_reference & ~open) == 4'h0,
                  $sformatf("NET_STATUS %h: an episode blamed on the reference is not open", data));
      expect_true(data[5] == (blamed_reference != 4'h0),
                  $sformatf("NET_STATUS %h: secondary distrusted differs from the reference blames", data));
      expect_true(!data[6] || (open[KIND_BAND] && !blamed_reference[KIND_BAND]),
                  $sformatf("NET_STATUS %h: band decision pending without an undecided band episode", data));
      if (data[1:0] != 2'(ADM_OFF) && (!data[2] || (data[3] && model.tick >= reload_grace_until) || data[4]))
        expect_true(data[7], $sformatf("NET_STATUS %h: network event without fault 28", data));
      if (data[1:0] == 2'(ADM_OFF)) expect_true(!data[7], $sformatf("NET_STATUS %h: fault 28 while off", data));
    endfunction

    // Output select: never onto a secondary that the model knows to be distrusted, and a
    // failover request of a primary blame that meets one drops tb_valid on the primary
    function void sys_edge(bit on_secondary, bit valid);
      if (!en_net) return;
      if (!select_before && distrusted_sure()) begin
        checks++;
        if (on_secondary) begin
          select_moves_while_distrusted++;
          fail("output select moved to a distrusted secondary");
        end
      end
      if (!on_secondary && distrusted_sure() && failover_requested_sure()) begin
        checks++;
        if (valid) fail("tb_valid high on the primary while a failover request meets a distrusted secondary");
      end
      select_before = on_secondary;
    endfunction

    // Band episodes are not modelled, so any state but off may distrust the secondary
    function bit distrust_possible();
      if (!en_net) return 1'b0;
      return state != ADM_OFF || ref_outlier() || level_unsure(0);
    endfunction

    // A reference blame the model is sure of, decided at least a bundle crossing ago
    function bit distrusted_sure();
      for (int k = 0; k < 3; k++)
        if (episode_open[k] && blame[k] == BLAME_REFERENCE && blame_sure[k] && model.tick > decided_tick[k] + 4)
          return 1'b1;
      return 1'b0;
    endfunction

    // A primary blame of a detector episode whose fault has the failover reaction, confirmed and
    // carried to clk_sys by now
    function bit failover_requested_sure();
      for (int k = 0; k < 3; k++)
        if (episode_open[k] && blame[k] == BLAME_PRIMARY && blame_sure[k] && model.tick > decided_tick[k] + 40 &&
            model.fault_cfg(3 + k)[0] && model.fault_cfg(3 + k)[5])
          return 1'b1;
      return 1'b0;
    endfunction

    // Band decision

    function void keep_band_values(admission_e state_at_evaluation, bit move, bit move_unsure);
      band_values_t v;
      for (int k = 0; k < 3; k++) begin
        v.nr[k] = nr.value(k);
        v.pn[k] = pn.value(k);
      end
      v.admitted_before = state_at_evaluation == ADM_ADMITTED;
      v.admitted_after = v.admitted_before;
      v.move = move;
      v.move_unsure = move_unsure;
      eval_values[model.tick] = v;
      if (eval_values.size() > 8) begin
        longint oldest;
        void'(eval_values.first(oldest));
        eval_values.delete(oldest);
      end
    endfunction

    // A sample differs from the model's by up to two clk_net periods, a difference of two by the
    // same, and PN also by a clk_sys period
    function int band_tolerance();
      real period;
      period = net_period_ns;
      if (model.tick < net_period_tick + (longint'(SLOT_TICKS) << (nr.slow_window - 10)) + 2 * SLOT_TICKS &&
          net_period_before_ns > period)
        period = net_period_before_ns;
      return int'(2.0 * period) + 4;
    endfunction

    static function bit near(int value, int threshold, int tolerance);
      int magnitude;
      magnitude = abs_of(value);
      return magnitude >= threshold - tolerance && magnitude <= threshold + tolerance;
    endfunction

    function int band_shift();
      return (nr.slow_window > nr.fast_window) ? nr.slow_window - nr.fast_window : 0;
    endfunction

    function int rate_change(int values[3]);
      return values[0] - (values[1] >>> band_shift());
    endfunction

    // Rate change, common rate change, phase and slow value of one series against their floors.
    // marginal is set when a value lies within the tolerance of its threshold, or the two rate
    // changes are too close to tell the larger, so the design may decide either way.
    function bit shows_deviation(int values[3], int other[3], output bit marginal);
      int h;
      int rate;
      int other_rate;
      int common;
      int tolerance;
      bit common_over;
      bit larger;
      h = band_shift();
      rate = rate_change(values);
      other_rate = rate_change(other);
      common = rate + other_rate;
      tolerance = band_tolerance();
      common_over = abs_of(common) > BAND_COMMON_NS + (BAND_COMMON_NS >> h);
      larger = abs_of(rate) > abs_of(other_rate);
      marginal = near(rate, BAND_FLOOR_NS + (BAND_FLOOR_NS >> h), tolerance) ||
          near(values[2], BAND_FLOOR_NS, tolerance) || near(values[1], nr.slow_off, tolerance) ||
          near(common, BAND_COMMON_NS + (BAND_COMMON_NS >> h), BAND_COMMON_SLACK_NS) ||
          (common_over && abs_of(abs_of(rate) - abs_of(other_rate)) <= 2 * tolerance);
      return abs_of(rate) > BAND_FLOOR_NS + (BAND_FLOOR_NS >> h) || (common_over && larger) ||
          abs_of(values[2]) > BAND_FLOOR_NS || abs_of(values[1]) > nr.slow_off;
    endfunction

    // Both readings of each series that its margins allow
    function void readings(band_values_t v, output bit nr_can[2], output bit pn_can[2]);
      bit marginal;
      bit shown;
      shown = shows_deviation(v.nr, v.pn, marginal);
      nr_can[shown] = 1'b1;
      nr_can[!shown] = marginal;
      shown = shows_deviation(v.pn, v.nr, marginal);
      pn_can[shown] = 1'b1;
      pn_can[!shown] = marginal;
    endfunction

    // Neither series can show a deviation at the last evaluation
    function bit band_evidence_calm();
      longint last;
      bit nr_can[2];
      bit pn_can[2];
      if (eval_values.size() == 0) return 1'b1;
      void'(eval_values.last(last));
      readings(eval_values[last], nr_can, pn_can);
      return !nr_can[1] && !pn_can[1];
    endfunction

    // Evaluation boundaries: the pair of a boundary tick is judged before that boundary's
    // evaluation at position 12, so the last evaluation before a pair is that of the boundary
    // before it and the next one that of the boundary at or after it
    static function longint boundary_before(longint pair_tick);
      return (pair_tick - 1) / SLOT_TICKS * SLOT_TICKS;
    endfunction

    static function longint boundary_from(longint pair_tick);
      return (pair_tick + SLOT_TICKS - 1) / SLOT_TICKS * SLOT_TICKS;
    endfunction

    function void add_outcome(ref band_episode_t episode, input blame_e blame, input longint first, input longint last,
                              input string how);
      band_outcome_t outcome;
      foreach (episode.outcomes[i])
        if (episode.outcomes[i].blame == blame && episode.outcomes[i].first == first) return;
      outcome.blame = blame;
      outcome.first = first;
      outcome.last = last;
      outcome.how = how;
      episode.outcomes.push_back(outcome);
      note($sformatf("band episode of pair %0d may blame the %s in ticks %0d to %0d (%s)", episode.rise_pair,
                     blame == BLAME_REFERENCE ? "reference" : "primary", first, last, how));
    endfunction

    // The rule of the next evaluation and of the fall: the reference when NR shows a deviation
    // and PN does not
    function void decide_pending(ref band_episode_t episode, input band_values_t v, input longint first,
                                 input longint last, input string how);
      bit nr_can[2];
      bit pn_can[2];
      if (!v.admitted_before) begin
        add_outcome(episode, BLAME_PRIMARY, first, last, {how, ", not admitted"});
        return;
      end
      readings(v, nr_can, pn_can);
      for (int a = 0; a < 2; a++)
        for (int b = 0; b < 2; b++)
          if (nr_can[a] && pn_can[b]) begin
            if (a == 1 && b == 0 && !v.move) add_outcome(episode, BLAME_REFERENCE, first, last, how);
            if (a == 1 && b == 0 && (v.move || v.move_unsure)) add_outcome(episode, BLAME_PRIMARY, first, last,
                                                                             {how, ", moved"});
            if (a != 1 || b != 0) add_outcome(episode, BLAME_PRIMARY, first, last, how);
          end
    endfunction

    // The band level as the testbench saw it after the pair of pair_tick
    function void band_pair(longint pair_tick, bit level);
      if (!en_net) return;
      if (band_episodes.size() > 0 && band_episodes[$].waiting) begin
        longint deciding;
        deciding = boundary_from(band_episodes[$].rise_pair);
        if (pair_tick > deciding && eval_values.exists(deciding)) begin
          decide_pending(band_episodes[$], eval_values[deciding], deciding + 12, deciding + 20, "next evaluation");
          band_episodes[$].waiting = 1'b0;
        end
      end
      if (level && !band_level) band_rise(pair_tick);
      if (!level && band_level) band_fall(pair_tick);
      band_level = level;
    endfunction

    function void band_rise(longint pair_tick);
      band_episode_t episode;
      longint last_evaluation;
      bit nr_can[2];
      bit pn_can[2];
      episode.rise_pair = pair_tick;
      episode.fall_pair = -1;
      episode.waiting = 1'b0;
      episode.moved_tick = -1;
      last_evaluation = boundary_before(pair_tick);
      if (!eval_values.exists(last_evaluation) || !eval_values[last_evaluation].admitted_after) begin
        add_outcome(episode, BLAME_PRIMARY, pair_tick, pair_tick + 16, "rise without an admitted source");
        band_episodes.push_back(episode);
        return;
      end
      readings(eval_values[last_evaluation], nr_can, pn_can);
      for (int a = 0; a < 2; a++)
        for (int b = 0; b < 2; b++) begin
          if (!nr_can[a] || !pn_can[b]) continue;
          if (a != b) add_outcome(episode, a ? BLAME_REFERENCE : BLAME_PRIMARY, pair_tick, pair_tick + 16, "rise");
          else episode.waiting = 1'b1;
        end
      band_episodes.push_back(episode);
    endfunction

    function void band_fall(longint pair_tick);
      band_episodes[$].fall_pair = pair_tick;
      if (!band_episodes[$].waiting) return;
      // the next evaluation has not come, so the fall decides
      if (eval_values.exists(boundary_before(pair_tick)))
        decide_pending(band_episodes[$], eval_values[boundary_before(pair_tick)], pair_tick, pair_tick + 16, "fall");
      else add_outcome(band_episodes[$], BLAME_PRIMARY, pair_tick, pair_tick + 16, "fall without values");
      band_episodes[$].waiting = 1'b0;
    endfunction

    // Does a fault rise at the tick with the blame fit the episode
    function bit band_fits(band_episode_t episode, blame_e blame, longint rise_tick);
      foreach (episode.outcomes[i])
        if (episode.outcomes[i].blame == blame && rise_tick >= episode.outcomes[i].first &&
            rise_tick <= episode.outcomes[i].last)
          return 1'b1;
      return 1'b0;
    endfunction

    function bit band_blame_sure(band_episode_t episode, output blame_e blame);
      blame = BLAME_NONE;
      if (episode.waiting || episode.outcomes.size() == 0) return 1'b0;
      blame = episode.outcomes[0].blame;
      foreach (episode.outcomes[i]) if (episode.outcomes[i].blame != blame) return 1'b0;
      return 1'b1;
    endfunction

    function void report();
      if (!en_net) return;
      $display("net model: state %s, evaluations %0d, blames primary %0d reference %0d network %0d, moved %0d, losses %0d to %0d, states taken from reads %0d, checks %0d, errors %0d",
               state.name(), evaluations, primary_blames, reference_blames, network_blames, moved_blames,
               losses_sure, losses_possible, resyncs, checks, errors);
    endfunction
  endclass

endpackage

// Failover controller model and its scoreboard against tb_status
package wtb_model_fo_pkg;
  timeunit 1ns; timeprecision 1ps;

  import wtb_model_pkg::*;
  import wtb_model_time_pkg::*;

  // Latency windows in clk_sys edges as the testbench counts them. The tick is observed at the
  // third or fourth clk_sys edge after its clk_ref edge (2 to 3 cycles later), tb_status shows a
  // move 10 cycles after the observing cycle or 11 after a clk_sys request, and the testbench
  // samples tb_status one edge later. One cycle each side covers the sampling of the two clocks.
  localparam int OBSERVE_FIRST = 3;
  localparam int OBSERVE_LAST = 4;
  localparam int SAMPLE_DELAY = 1;
  localparam int SLACK = 1;
  localparam int TICK_FIRST = OBSERVE_FIRST + 10 + SAMPLE_DELAY - SLACK;
  localparam int TICK_LAST = OBSERVE_LAST + 10 + SAMPLE_DELAY + SLACK;
  localparam int SYS_FIRST = 11 + SAMPLE_DELAY - SLACK;
  localparam int SYS_LAST = 11 + SAMPLE_DELAY + SLACK;
  // A load acts as a manual switch in the cycle after the one that observes its tick, so tb_status
  // shows it 12 cycles after the observing cycle.
  localparam int LOAD_FIRST = OBSERVE_FIRST + 12 + SAMPLE_DELAY - SLACK;
  localparam int LOAD_LAST = OBSERVE_LAST + 12 + SAMPLE_DELAY + SLACK;
  // the settle state adds 4 cycles and waits for the reloaded primary
  localparam int SETTLE_FIRST = 4;
  localparam int SETTLE_LAST = 5;
  localparam int CANDIDATES_MAX = 32;
  // After a clk_ref reset the first snapshot (tick 16) seeds the secondary, which is valid four
  // cycles after it arrives. After a stall the next snapshot reseeds it. Either waits one more
  // snapshot for each snapshot it skips, which the model foresees from the step rule and the
  // stale source after a clk_sys stall.
  localparam int RESEED_TICKS_MIN = 17;
  localparam int RESEED_TICKS_MAX = 44;
  localparam int STALL_RESEED_TICKS_MAX = 24;
  // A snapshot is stale from a clk_sys stop until the primary load of the sys_reload episode or
  // for 8 more observed ticks without one
  localparam int STALE_TICKS = 9;
  localparam int RESTART_GAP_CYCLES = 4;
  // A clk_sys stall longer than 3 clk_ref cycles is followed by a sys_reload episode, whose load
  // takes the primary from the secondary. We take only a gap of 4 cycles as sure.
  localparam real RELOAD_GAP_NS = 4.0 * REF_PERIOD_NS;
  // clk_sys cycles per tick at 3% between the clocks
  localparam int TICK_CYCLES_MAX = 8;
  // both_bad and tb_valid are checked only this far from the edges of a clk_ref outage
  localparam int OUTAGE_SETTLE_CYCLES = 40;
  // After a clk_ref reset the pairs of ticks 16 and 32 are not usable, so the first usable pair is
  // that of tick 48. The cross-check takes a stall like a reset, so there the third snapshot
  // after clk_ref restarts gives the first usable pair.
  localparam int FIRST_USABLE_RESET_TICK = 48;
  localparam int FIRST_USABLE_STALL_SNAPSHOT = 3;
  localparam int RESEED_RESET_TICK = 16;
  // The pair's excursion reaches the controller in the bundle of a later tick, at the latest
  // before the next pair's could.
  localparam int EXCURSION_TICKS = 16;
  // The lag is known to a cycle at both ends, to the phase of the pairs before the outage, and to
  // one tick where clk_sys missed the last tick before a reset.
  localparam real LAG_MARGIN_NS = 30.0;
  // After an excursion the re-phase comes at the next observed tick. The specification gives the
  // latency of neither the excursion nor its holdover, so lockout must only follow the holdover
  // that tb_status shows within two ticks and the settle state.
  localparam int CHAIN_FIRST = 1;
  localparam int CHAIN_LAST = 2 * TICK_CYCLES_MAX + SETTLE_LAST + 2 * SLACK;

  typedef enum int {
    CTL_PRIMARY,
    CTL_HOLDOVER,
    CTL_REPHASE,
    CTL_SETTLE,
    CTL_LOCKOUT,
    CTL_READY
  } ctl_state_e;

  // Predicted moves and the controller state at a clk_ref outage, for coverage
  typedef enum int {
    MOVE_FAULT_TO_HOLDOVER,
    MOVE_SYS_FAULT_TO_HOLDOVER,
    MOVE_MANUAL_TO_HOLDOVER,
    MOVE_LOAD_TO_HOLDOVER,
    MOVE_HOLDOVER_TO_REPHASE,
    MOVE_REPHASE_TO_SETTLE,
    MOVE_SETTLE_TO_LOCKOUT,
    MOVE_LOCKOUT_TO_READY,
    MOVE_LOCKOUT_TO_HOLDOVER,
    MOVE_READY_TO_HOLDOVER,
    MOVE_LOCKOUT_EXCURSION,
    MOVE_READY_EXCURSION,
    MOVE_READY_TO_PRIMARY,
    MOVE_HELD_OVER_OUTAGE,
    MOVE_RESET_IN_PRIMARY,
    MOVE_RESET_IN_HOLDOVER,
    MOVE_RESET_IN_REPHASE,
    MOVE_RESET_IN_LOCKOUT,
    MOVE_RESET_IN_READY,
    MOVE_STALL_IN_PRIMARY,
    MOVE_STALL_IN_HOLDOVER,
    MOVE_STALL_IN_REPHASE,
    MOVE_STALL_IN_LOCKOUT,
    MOVE_STALL_IN_READY
  } fo_move_e;

  function automatic fo_state_e view_of_state(ctl_state_e state);
    case (state)
      CTL_PRIMARY: return FO_PRIMARY;
      CTL_LOCKOUT: return FO_LOCKOUT;
      CTL_READY: return FO_READY;
      default: return FO_HOLDOVER;
    endcase
  endfunction

  // What a move's window is counted from
  typedef enum int {
    FROM_TICK,
    FROM_SYS,
    FROM_LOAD,
    FROM_SETTLE
  } origin_e;

  // A move the output must show within a window of clk_sys cycles
  typedef struct {
    fo_state_e   view;
    origin_e origin;
    longint  base;
    longint  first;
    longint  last;
    string   cause;
    // the window is counted from the cycle that showed the move before it
    bit      chained;
  } expect_t;

  // One reading of the controller. Where the specification leaves an order open, the model keeps
  // one candidate per reading and drops those that the output contradicts.
  class wtb_fo_candidate;
    ctl_state_e state;
    // observed slot ticks in a row with the request low, and no request between them
    int         low_slots;
    int         lockout_count;
    longint     rephase_tick;
    bit         hold_active;
    bit         held_request;
    int         hold_left;
    // this reading takes the bundle of the current slot tick as not yet valid
    bit         bundle_invalid;
    // the output was on the secondary at a clk_ref outage and no re-phase has followed
    bit         lag_armed;
    // the next lockout follows a re-phase after a band excursion
    bit         chain_lockout;
    longint     rephased_tick;
    fo_state_e      shown;
    fo_state_e      last_view;
    expect_t    pending[$];
    string      label;

    function new();
      reset();
    endfunction

    function void reset();
      state = CTL_PRIMARY;
      low_slots = 0;
      lockout_count = 0;
      rephase_tick = -1;
      hold_active = 1'b0;
      held_request = 1'b0;
      hold_left = 0;
      bundle_invalid = 1'b0;
      lag_armed = 1'b0;
      chain_lockout = 1'b0;
      rephased_tick = -1;
      shown = FO_PRIMARY;
      last_view = FO_PRIMARY;
      pending.delete();
    endfunction

    function wtb_fo_candidate copy(string suffix);
      wtb_fo_candidate other;
      other = new();
      other.state = state;
      other.low_slots = low_slots;
      other.lockout_count = lockout_count;
      other.rephase_tick = rephase_tick;
      other.hold_active = hold_active;
      other.held_request = held_request;
      other.hold_left = hold_left;
      other.bundle_invalid = bundle_invalid;
      other.lag_armed = lag_armed;
      other.chain_lockout = chain_lockout;
      other.rephased_tick = rephased_tick;
      other.shown = shown;
      other.last_view = last_view;
      other.pending = pending;
      other.label = {label, suffix};
      return other;
    endfunction

    function bit same_as(wtb_fo_candidate other);
      if (state != other.state || low_slots != other.low_slots || lockout_count != other.lockout_count ||
          rephase_tick != other.rephase_tick || hold_active != other.hold_active ||
          held_request != other.held_request || hold_left != other.hold_left || shown != other.shown ||
          lag_armed != other.lag_armed || chain_lockout != other.chain_lockout ||
          last_view != other.last_view || pending.size() != other.pending.size())
        return 1'b0;
      foreach (pending[i])
        if (pending[i].view != other.pending[i].view || pending[i].first != other.pending[i].first ||
            pending[i].last != other.pending[i].last)
          return 1'b0;
      return 1'b1;
    endfunction

    // Record a move and the window in which tb_status must show it
    function void move_to(ctl_state_e next, origin_e origin, longint base, longint extra, string cause);
      fo_state_e view;
      expect_t item;
      state = next;
      view = view_of_state(next);
      if (view == last_view) return;
      last_view = view;
      item.view = view;
      item.origin = origin;
      item.base = base;
      item.cause = cause;
      item.chained = 1'b0;
      case (origin)
        FROM_TICK: begin
          item.first = base + TICK_FIRST;
          item.last = base + TICK_LAST;
        end
        FROM_SYS: begin
          item.first = base + SYS_FIRST;
          item.last = base + SYS_LAST;
        end
        FROM_LOAD: begin
          item.first = base + LOAD_FIRST;
          item.last = base + LOAD_LAST;
        end
        default: begin
          item.first = base + TICK_FIRST + SETTLE_FIRST;
          item.last = base + TICK_LAST + SETTLE_LAST;
        end
      endcase
      item.last += extra;
      pending.push_back(item);
    endfunction

    // The lockout after the re-phase of an excursion, timed from the holdover that tb_status shows
    function void chain_last_move();
      if (pending.size() == 0 || pending[$].view != FO_LOCKOUT) return;
      pending[$].chained = 1'b1;
      pending[$].first = pending[$].base;
    endfunction
  endclass

  class wtb_fo_model;
    wtb_model model;
    bit       enabled;
    longint   cycle;
    int       checks;
    int       errors;
    int       reported;
    bit       trace;

    wtb_fo_candidate candidates[$];

    // what clk_sys sees of clk_ref
    longint edge_cycle[longint];
    longint last_edge_cycle;
    longint last_tick;
    bit     ref_in_reset;
    bit     ref_declared;
    longint outage_end_cycle;
    longint outage_begin_cycle;
    bit     outage_seen;
    longint valid_min_tick;
    longint valid_from_tick;
    int     reseed_wait_ticks;
    bit     requested_secondary;
    // clk_sys is in reset, where a clk_ref outage leaves no held request
    bit     sys_in_reset;

    // failover request of the fault unit, live inputs two edges back reach the bundle
    bit     live_history[2];
    bit     bundle_request;

    // results
    int     moves[fo_move_e];
    // cycles from the origin of a move to the cycle that showed it, by origin
    longint latency_min[origin_e];
    longint latency_max[origin_e];
    // the cycle from which the scoreboard judges again after a mismatch
    longint quiet_until;
    logic [5:0] previous_status;
    int     forks;
    int     dropped;
    int     both_bad_checks;
    // set by the testbench while the vote may distrust the secondary, which also sets both_bad
    bit     vote_distrust_possible;
    int     outages;
    longint mismatch_cycles;
    longint mismatch_outage;

    // the last tick before the present clk_ref outage, and the first usable pair after it
    longint outage_tick;
    longint outage_edge;
    bit     outage_reset;
    longint usable_tick;
    // A seed that waits, or a first pair that clk_sys missed, can put the first usable pair this
    // many ticks later
    longint usable_wait_ticks;
    // the latest snapshot that may give the first pair after the outage
    longint first_pair_last;
    // The first and the latest snapshot that the seed or reseed after the outage may take. The
    // wait is open while a step or a clk_sys stall can still make it skip the latest one.
    longint seed_first;
    longint seed_last;
    bit     seed_open;
    // newest step since the clk_ref reset, by its apply ticks, -1 for none
    longint step_first;
    longint step_last;
    int     op_serial;
    // tick count and time of the previous clk_sys edge, which tell a clk_sys stall
    longint sys_tick;
    realtime sys_time;
    int     excursions;
    int     excursions_open;
    int     lags_judged;

    covergroup cg_fo_model with function sample (fo_move_e move);
      cp_move : coverpoint move {bins move_kind[] = {[MOVE_FAULT_TO_HOLDOVER : MOVE_STALL_IN_READY]};}
    endgroup

    function new(wtb_model handle);
      wtb_fo_candidate first;
      cg_fo_model = new();
      model = handle;
      enabled = 1'b0;
      cycle = 0;
      checks = 0;
      errors = 0;
      reported = 0;
      forks = 0;
      dropped = 0;
      both_bad_checks = 0;
      vote_distrust_possible = 1'b0;
      outages = 0;
      mismatch_cycles = 0;
      mismatch_outage = -2;
      outage_tick = -1;
      outage_edge = -1;
      outage_reset = 1'b0;
      usable_tick = -1;
      usable_wait_ticks = 0;
      first_pair_last = -1;
      seed_first = -1;
      seed_last = -1;
      seed_open = 1'b0;
      step_first = -1;
      step_last = -1;
      op_serial = model.op_serial;
      sys_tick = 0;
      sys_time = 0.0;
      excursions = 0;
      excursions_open = 0;
      lags_judged = 0;
      trace = $test$plusargs("fo_trace");
      last_edge_cycle = -1;
      last_tick = 0;
      ref_in_reset = 1'b0;
      ref_declared = 1'b0;
      outage_begin_cycle = -1;
      outage_end_cycle = -1;
      outage_seen = 1'b0;
      valid_from_tick = RESEED_TICKS_MAX;
      requested_secondary = 1'b0;
      sys_in_reset = 1'b0;
      valid_min_tick = RESEED_TICKS_MIN;
      reseed_wait_ticks = 0;
      quiet_until = -1;
      previous_status = '0;
      live_history = '{1'b0, 1'b0};
      bundle_request = 1'b0;
      first = new();
      first.label = "main";
      candidates.push_back(first);
    endfunction

    function void fail(string message);
      errors++;
      reported++;
      if (reported <= 20) $display("ASSERTION FAILED: failover model: %s at %0t", message, $realtime);
    endfunction

    function void note(string message);
      if (trace) $display("fo model %0t cycle %0d: %s", $realtime, cycle, message);
    endfunction

    function void count_move(fo_move_e move);
      if (!enabled) return;
      note(move.name());
      if (!moves.exists(move)) moves[move] = 0;
      moves[move]++;
      cg_fo_model.sample(move);
    endfunction

    // Faults whose confirmation in clk_ref raises the failover request. clk_ref reloads the active
    // set on the edge of tick 1 after a reset, so the reset set never judges a tick.
    function bit live_request();
      logic [31:0] mask;
      for (int i = 0; i < 32; i++) mask[i] = model.fault_cfg(32 + i)[0] && model.fault_cfg(32 + i)[5];
      return |(model.fault_in_sync[1] & mask);
    endfunction

    // Observed slot ticks the controller keeps the held request for, from the slow window
    function int hold_slots();
      int window;
      window = int'(model.active[cfg_index(A_DET_WIN)][12:8]);
      if (window < 10 || window > 16) window = 16;
      return (1 << (window - 10)) + 2;
    endfunction

    function int lockout_slots();
      return int'(model.active[cfg_index(A_FO_CTRL)][15:0]);
    endfunction

    // Split every candidate in two where the specification leaves a choice open
    function void fork_all(string what);
      int count;
      count = candidates.size();
      if (count * 2 > CANDIDATES_MAX) begin
        fail($sformatf("more than %0d readings of the controller at %s", CANDIDATES_MAX, what));
        return;
      end
      forks++;
      for (int i = 0; i < count; i++) candidates.push_back(candidates[i].copy({"/", what}));
    endfunction

    //
    // Inputs from the testbench
    //

    // clk_ref edge with the logic running, after the reference model has taken it
    function void ref_edge(longint tick);
      bit request;
      bit slot;
      edge_cycle[tick] = cycle;
      last_tick = tick;
      edge_cycle.delete(tick - 64);
      last_edge_cycle = cycle;

      // A load that changed the requested source was seen by clk_sys at the previous tick, which
      // is a slot boundary. A CTRL write that the reference model took since the last clk_sys
      // edge is left to the clk_sys side.
      if (model.requested_secondary != requested_secondary && tick >= 1 && (tick - 1) % SLOT_TICKS == 0) begin
        requested_secondary = model.requested_secondary;
        manual_request(requested_secondary, edge_reference(tick - 1), 1'b1, tick - 1);
      end

      request = live_history[1];
      live_history[1] = live_history[0];
      live_history[0] = live_request();
      bundle_request = request;

      // Right after a clk_ref outage the first valid bundle is known only to a window of ticks. A
      // slot tick in that window counts for the lockout and the hold in one reading and not in
      // the other.
      slot = tick % SLOT_TICKS == 0;
      if (slot && tick >= valid_min_tick && tick < valid_from_tick && counts_valid_slots()) begin
        int count;
        count = candidates.size();
        fork_all($sformatf("bundle valid at tick %0d", tick));
        for (int i = count; i < candidates.size(); i++) candidates[i].bundle_invalid = 1'b1;
      end
      foreach (candidates[i]) observe_tick(candidates[i], tick, request);
      if (tick == usable_tick) judge_lag(tick);
      merge_candidates();
    endfunction

    // The first usable pair after a clk_ref outage on the secondary. The secondary was seeded from
    // the held source time, the clamp of the last tick before the outage, so the pair's offset is
    // the primary's advance since that tick less the secondary's.
    function void judge_lag(longint tick);
      real    pri_ns;
      real    sec_ns;
      real    lag_ns;
      real    lag_high_ns;
      real    band;
      longint sec_ticks;
      bit     armed;
      usable_tick = -1;
      armed = 1'b0;
      foreach (candidates[i]) armed |= candidates[i].lag_armed;
      if (!armed) return;
      // after a reset the secondary starts from the frozen output at its seed, which a skipped
      // snapshot leaves known only to a range
      sec_ticks = outage_reset ? tick - seed_first + 1 : tick - outage_tick;
      pri_ns = real'(cycle - outage_edge) * time_to_ns(96'(model.pri_inc()));
      sec_ns = real'(sec_ticks) * time_to_ns(96'(model.sec_inc()));
      lag_ns = pri_ns - sec_ns;
      lag_high_ns = outage_reset ? lag_ns + real'(seed_last - seed_first) * time_to_ns(96'(model.sec_inc())) : lag_ns;
      band = model.band_ns();
      lags_judged++;
      note($sformatf("pair at tick %0d after the outage lags by %.1f to %.1f ns, band %.1f ns", tick, lag_ns,
                     lag_high_ns, band));
      if (lag_high_ns < band - LAG_MARGIN_NS && lag_ns > -band + LAG_MARGIN_NS) begin
        foreach (candidates[i]) candidates[i].lag_armed = 1'b0;
        return;
      end
      if (lag_ns <= band + LAG_MARGIN_NS && lag_high_ns >= -band - LAG_MARGIN_NS) begin
        int count;
        count = candidates.size();
        fork_all($sformatf("lag of %.1f ns at a band of %.1f ns", lag_ns, band));
        for (int i = 0; i < count; i++) candidates[i].lag_armed = 1'b0;
        excursions_open++;
      end
      if (slot_within(tick, EXCURSION_TICKS + 1 + int'(usable_wait_ticks)))
        fail($sformatf("band excursion of tick %0d near a slot tick, which the test must avoid", tick));
      foreach (candidates[i]) begin
        wtb_fo_candidate c;
        c = candidates[i];
        if (!c.lag_armed) continue;
        c.lag_armed = 1'b0;
        if (c.state != CTL_LOCKOUT && c.state != CTL_READY) continue;
        if (i == 0) begin
          excursions++;
          count_move(c.state == CTL_LOCKOUT ? MOVE_LOCKOUT_EXCURSION : MOVE_READY_EXCURSION);
        end
        c.move_to(CTL_HOLDOVER, FROM_TICK, cycle, (EXCURSION_TICKS + usable_wait_ticks) * TICK_CYCLES_MAX,
                  $sformatf("band excursion of %.1f ns at tick %0d", lag_ns, tick));
        if (c.low_slots >= 2) begin
          c.state = CTL_REPHASE;
          c.rephase_tick = tick;
          c.chain_lockout = 1'b1;
        end
      end
    endfunction

    function bit slot_within(longint tick, int ticks);
      return (tick % SLOT_TICKS) + ticks >= SLOT_TICKS;
    endfunction

    // Readings that have come to the same state are one
    function void merge_candidates();
      wtb_fo_candidate kept[$];
      foreach (candidates[i]) begin
        bit found;
        found = 1'b0;
        foreach (kept[j]) if (kept[j].same_as(candidates[i])) found = 1'b1;
        if (!found) kept.push_back(candidates[i]);
      end
      candidates = kept;
    endfunction

    function bit counts_valid_slots();
      foreach (candidates[i]) if (candidates[i].hold_active || candidates[i].state == CTL_LOCKOUT) return 1'b1;
      return 1'b0;
    endfunction

    function longint edge_reference(longint tick);
      return edge_cycle.exists(tick) ? edge_cycle[tick] : cycle;
    endfunction

    // One observed tick and its bundle
    function void observe_tick(wtb_fo_candidate c, longint tick, bit live);
      bit     request;
      bit     slot;
      bit     valid_slot;
      longint edge_time;
      edge_time = edge_reference(tick);
      slot = tick % SLOT_TICKS == 0;
      valid_slot = slot && tick >= valid_min_tick && !c.bundle_invalid;
      c.bundle_invalid = 1'b0;
      // the held request counts with its value also at the slot tick at which the hold ends
      request = live || (c.hold_active && c.held_request);
      // the controller follows the low slots at every observed slot tick in every state, so a
      // holdover entered after a whole low slot goes on to the re-phase at once
      if (request) c.low_slots = 0;
      else if (slot && c.low_slots < 2) c.low_slots++;

      case (c.state)
        CTL_PRIMARY: begin
          if (request) begin
            c.move_to(CTL_HOLDOVER, FROM_TICK, edge_time, 0, $sformatf("failover request at tick %0d", tick));
            if (c == candidates[0]) count_move(MOVE_FAULT_TO_HOLDOVER);
          end
        end
        CTL_HOLDOVER: begin
          if (c.low_slots >= 2) begin
            c.state = CTL_REPHASE;
            c.rephase_tick = tick;
            if (c == candidates[0]) count_move(MOVE_HOLDOVER_TO_REPHASE);
          end
        end
        CTL_REPHASE: begin
          // the first valid bundle after a clk_ref outage comes at a tick known only to a window
          if (tick > c.rephase_tick && tick >= valid_min_tick) begin
            longint late;
            late = (tick < valid_from_tick) ? longint'(valid_from_tick - tick) * TICK_CYCLES_MAX : 0;
            rephase_at(c, tick, edge_time, late);
          end
        end
        CTL_LOCKOUT: begin
          if (request) begin
            back_to_holdover(c, edge_time, tick, MOVE_LOCKOUT_TO_HOLDOVER);
          end else if (valid_slot) begin
            c.lockout_count++;
            if (c.lockout_count >= lockout_slots()) begin
              c.move_to(CTL_READY, FROM_TICK, edge_time, 0,
                        $sformatf("lockout of %0d slots ends at tick %0d", lockout_slots(), tick));
              if (c == candidates[0]) count_move(MOVE_LOCKOUT_TO_READY);
              try_gate(c, FROM_TICK, edge_time, "gate open at the end of the lockout");
            end
          end
        end
        CTL_READY: begin
          if (request) begin
            back_to_holdover(c, edge_time, tick, MOVE_READY_TO_HOLDOVER);
          end else begin
            try_gate(c, FROM_TICK, edge_time, $sformatf("gate opens at tick %0d", tick));
          end
        end
        default: ;
      endcase

      // the held request counts down at observed slot ticks with a valid bundle, and the gate
      // can open once it has ended
      if (c.hold_active && valid_slot) begin
        c.hold_left--;
        if (c.hold_left <= 0) begin
          c.hold_active = 1'b0;
          c.held_request = 1'b0;
          if (!request) try_gate(c, FROM_TICK, edge_time, $sformatf("gate opens at the end of the hold at tick %0d", tick));
        end
      end
    endfunction

    // The re-phase loads the primary from the secondary, which also ends any lag after an outage
    function void rephase_at(wtb_fo_candidate c, longint tick, longint edge_time, longint late);
      c.lockout_count = 0;
      c.lag_armed = 1'b0;
      c.rephased_tick = tick;
      c.move_to(CTL_LOCKOUT, FROM_SETTLE, edge_time, late, $sformatf("re-phase at tick %0d and settle", tick));
      if (c.chain_lockout) c.chain_last_move();
      c.chain_lockout = 1'b0;
      if (c == candidates[0]) begin
        count_move(MOVE_REPHASE_TO_SETTLE);
        count_move(MOVE_SETTLE_TO_LOCKOUT);
      end
    endfunction

    // The last tick edge is so close that clk_sys may observe it only after this cycle
    function bit last_tick_unobserved(longint from_cycle);
      return last_edge_cycle >= 0 && last_edge_cycle + OBSERVE_LAST + SLACK >= from_cycle;
    endfunction

    function void back_to_holdover(wtb_fo_candidate c, longint edge_time, longint tick, fo_move_e move);
      c.move_to(CTL_HOLDOVER, FROM_TICK, edge_time, 0,
                $sformatf("failover request in %s at tick %0d", c.state.name(), tick));
      if (c == candidates[0]) count_move(move);
    endfunction

    // The gate of the ready state. It opens one cycle after its conditions hold, which the
    // window takes in.
    function void try_gate(wtb_fo_candidate c, origin_e origin, longint base, string cause);
      if (c.state != CTL_READY) return;
      // the gate stays shut for the whole hold after an outage, also with low held requests
      if (bundle_request || requested_secondary || c.hold_active) return;
      if (ref_in_reset || ref_declared) return;
      c.move_to(CTL_PRIMARY, origin, base, 1, cause);
      if (c == candidates[0]) count_move(MOVE_READY_TO_PRIMARY);
    endfunction

    // A request for a source, from CTRL or from a load
    function void manual_request(bit secondary, longint base, bit from_load, longint rephase_after);
      origin_e origin;
      origin = from_load ? FROM_LOAD : FROM_SYS;
      note($sformatf("request for the %s%s", secondary ? "secondary" : "primary", from_load ? " by a load" : ""));
      foreach (candidates[i]) begin
        wtb_fo_candidate c;
        c = candidates[i];
        if (secondary && c.state == CTL_PRIMARY) begin
          c.move_to(CTL_HOLDOVER, origin, base, 0, from_load ? "load of sel_secondary" : "switch to the secondary");
          if (c.low_slots >= 2) begin
            c.state = CTL_REPHASE;
            c.rephase_tick = rephase_after;
            if (i == 0) count_move(MOVE_HOLDOVER_TO_REPHASE);
          end
          if (i == 0) count_move(from_load ? MOVE_LOAD_TO_HOLDOVER : MOVE_MANUAL_TO_HOLDOVER);
        end else if (!secondary) begin
          try_gate(c, origin, base, from_load ? "load of sel_primary opens the gate" : "switch to the primary opens the gate");
        end
      end
      // A switch that comes between a tick's clk_ref edge and its observation is re-phased at that
      // tick in one reading and at the next in the other.
      if (secondary && !from_load && last_tick_unobserved(base + 2) && last_tick >= valid_min_tick) begin
        bit waiting;
        waiting = 1'b0;
        foreach (candidates[i])
          waiting |= candidates[i].state == CTL_REPHASE && candidates[i].rephase_tick == last_tick;
        if (waiting) begin
          int count;
          count = candidates.size();
          fork_all($sformatf("tick %0d observed after the switch", last_tick));
          for (int i = count; i < candidates.size(); i++)
            if (candidates[i].state == CTL_REPHASE && candidates[i].rephase_tick == last_tick)
              rephase_at(candidates[i], last_tick, edge_reference(last_tick), 0);
        end
      end
    endfunction

    // A clk_sys fault with the failover reaction, whose level rose in this cycle
    function void sys_fault_event(int fault);
      if (!(model.fault_cfg(fault)[0] && model.fault_cfg(fault)[5])) return;
      note($sformatf("clk_sys fault %0d", fault));
      foreach (candidates[i]) begin
        wtb_fo_candidate c;
        c = candidates[i];
        case (c.state)
          CTL_PRIMARY, CTL_LOCKOUT, CTL_READY: begin
            if (i == 0) begin
              case (c.state)
                CTL_PRIMARY: count_move(MOVE_SYS_FAULT_TO_HOLDOVER);
                CTL_LOCKOUT: count_move(MOVE_LOCKOUT_TO_HOLDOVER);
                default: count_move(MOVE_READY_TO_HOLDOVER);
              endcase
            end
            c.move_to(CTL_HOLDOVER, FROM_SYS, cycle, 0, $sformatf("clk_sys fault %0d", fault));
            c.low_slots = 0;
          end
          CTL_HOLDOVER: c.low_slots = 0;
          default: fail($sformatf("clk_sys fault %0d in the re-phase, which the test must avoid", fault));
        endcase
      end
    endfunction

    // clk_ref outage: rst_ref_n fell, or clk_sys declared clk_ref lost
    function void outage_begin(bit reset);
      fo_move_e move;
      if (reset) begin
        ref_in_reset = 1'b1;
        step_first = -1;
        step_last = -1;
      end else begin
        ref_declared = 1'b1;
      end
      if (outage_seen || sys_in_reset) return;
      outage_seen = 1'b1;
      outages++;
      outage_begin_cycle = cycle;
      outage_tick = last_tick;
      outage_edge = last_edge_cycle;
      outage_reset = reset;
      usable_tick = -1;
      case (candidates[0].state)
        CTL_PRIMARY: move = reset ? MOVE_RESET_IN_PRIMARY : MOVE_STALL_IN_PRIMARY;
        CTL_HOLDOVER: move = reset ? MOVE_RESET_IN_HOLDOVER : MOVE_STALL_IN_HOLDOVER;
        CTL_LOCKOUT: move = reset ? MOVE_RESET_IN_LOCKOUT : MOVE_STALL_IN_LOCKOUT;
        CTL_READY: move = reset ? MOVE_RESET_IN_READY : MOVE_STALL_IN_READY;
        default: move = reset ? MOVE_RESET_IN_REPHASE : MOVE_STALL_IN_REPHASE;
      endcase
      count_move(move);
      note($sformatf("clk_ref %s in state %s, request %0d", reset ? "reset" : "declared lost",
                     candidates[0].state.name(), bundle_request));
      // A reset right after a tick's clk_ref edge can return the count to zero before clk_sys
      // observes the tick, so a re-phase at that tick may not have happened.
      if (reset && last_tick_unobserved(cycle) && rephased_at_last_tick()) begin
        int count;
        count = candidates.size();
        fork_all($sformatf("tick %0d lost to the reset", last_tick));
        for (int i = count; i < candidates.size(); i++) undo_rephase(candidates[i]);
      end
      // the request of the last observed bundle is kept over the outage
      foreach (candidates[i]) begin
        wtb_fo_candidate c;
        c = candidates[i];
        c.held_request = bundle_request || (c.hold_active && c.held_request);
        c.hold_active = 1'b1;
        c.hold_left = hold_slots();
        c.lag_armed = c.state != CTL_PRIMARY;
        if (c.held_request && i == 0) count_move(MOVE_HELD_OVER_OUTAGE);
        // the tick count restarts after a reset, so any later valid tick ends the re-phase
        if (reset && c.state == CTL_REPHASE) c.rephase_tick = -1;
      end
      // clk_sys observes the return of the count to zero as a tick. Whether it counts as a low
      // slot tick is open, so a reading that counts it is kept where it completes a low slot.
      if (reset && zero_tick_matters()) begin
        int count;
        count = candidates.size();
        fork_all("count back at zero");
        for (int i = count; i < candidates.size(); i++) zero_slot_tick(candidates[i]);
      end
    endfunction

    function bit rephased_at_last_tick();
      foreach (candidates[i])
        if (candidates[i].state == CTL_LOCKOUT && candidates[i].rephased_tick == last_tick) return 1'b1;
      return 1'b0;
    endfunction

    function void undo_rephase(wtb_fo_candidate c);
      if (c.state != CTL_LOCKOUT || c.rephased_tick != last_tick) return;
      if (c.pending.size() > 0 && c.pending[$].view == FO_LOCKOUT) void'(c.pending.pop_back());
      c.state = CTL_REPHASE;
      c.rephase_tick = -1;
      c.rephased_tick = -1;
      c.last_view = FO_HOLDOVER;
    endfunction

    function bit zero_tick_matters();
      foreach (candidates[i]) if (candidates[i].low_slots == 1 && !candidates[i].held_request) return 1'b1;
      return 1'b0;
    endfunction

    function void zero_slot_tick(wtb_fo_candidate c);
      if (c.held_request || c.low_slots >= 2) return;
      c.low_slots++;
      if (c.state == CTL_HOLDOVER && c.low_slots >= 2) begin
        c.state = CTL_REPHASE;
        c.rephase_tick = -1;
      end
    endfunction

    // clk_ref runs again: after a reset the tick count restarts with the reset configuration
    function void outage_end(bit reset, longint tick_now);
      if (reset) begin
        ref_in_reset = 1'b0;
        live_history = '{1'b0, 1'b0};
        valid_min_tick = RESEED_TICKS_MIN;
        valid_from_tick = RESEED_TICKS_MAX;
        seed_first = RESEED_RESET_TICK;
      end else begin
        ref_declared = 1'b0;
        valid_min_tick = tick_now + 1;
        valid_from_tick = tick_now + STALL_RESEED_TICKS_MAX;
        seed_first = (tick_now / SNAP_TICKS + 1) * SNAP_TICKS;
      end
      seed_last = seed_first;
      seed_open = 1'b1;
      first_pair_last = seed_first;
      reseed_wait_ticks = 0;
      usable_wait_ticks = 0;
      if (!ref_in_reset && !ref_declared) begin
        outage_seen = 1'b0;
        outage_end_cycle = cycle;
        usable_tick = outage_reset ? FIRST_USABLE_RESET_TICK : (outage_tick / 16 + FIRST_USABLE_STALL_SNAPSHOT) * 16;
      end
      foreach (candidates[i]) candidates[i].hold_left = hold_slots();
      wait_for_skips(-1, -1);
    endfunction

    // The seed or reseed waits one snapshot while the step rule may skip the latest one it may
    // take, or a clk_sys stall may have missed it or left it stale. The first seed after a reset
    // takes a stale source. The first valid bundle, the re-phase that waits for it and the first
    // usable pair wait with the seed. A snapshot that clk_sys missed gives no pair, so the two
    // pairs left out after the outage come later too.
    function void wait_for_skips(longint sys_stop, longint sys_start);
      longint usable_last;
      if (!seed_open) return;
      while (sys_stop >= 0 && first_pair_last >= sys_stop && first_pair_last <= sys_start)
        first_pair_last += SNAP_TICKS;
      while (landing_may_skip(step_first + 1, step_last + 1) ||
             (sys_stop >= 0 && seed_last >= sys_stop &&
              seed_last <= sys_start + (outage_reset ? 0 : STALE_TICKS))) begin
        note($sformatf("seed may skip the snapshot of tick %0d", seed_last));
        seed_last += SNAP_TICKS;
        valid_from_tick += SNAP_TICKS;
        reseed_wait_ticks += SNAP_TICKS;
        foreach (candidates[i])
          foreach (candidates[i].pending[n])
            if (candidates[i].pending[n].origin == FROM_SETTLE && candidates[i].pending[n].base >= outage_end_cycle)
              candidates[i].pending[n].last += longint'(SNAP_TICKS) * TICK_CYCLES_MAX;
      end
      usable_last = first_pair_last + 2 * SNAP_TICKS;
      if (usable_last < seed_last + SNAP_TICKS) usable_last = seed_last + SNAP_TICKS;
      if (usable_tick >= 0 && usable_last - usable_tick > usable_wait_ticks)
        usable_wait_ticks = usable_last - usable_tick;
    endfunction

    // The step rule for the latest snapshot, with a landing known from the first to the last tick
    function bit landing_may_skip(longint first, longint last);
      if (first <= 0) return 1'b0;
      for (longint landing = first; landing <= last; landing++) begin
        bit sure;
        bit may;
        step_rule(landing, seed_last, sure, may);
        if (sure || may) return 1'b1;
      end
      return 1'b0;
    endfunction

    // An accepted step, and the end of the wait once the latest snapshot has surely arrived. A
    // base correction is presented at slot position 41, after the snapshot of position 32 has
    // arrived and too early to hold back the one of position 48, so it never makes a seed wait.
    function void follow_seed();
      if (model.op_serial != op_serial) begin
        op_serial = model.op_serial;
        if (model.op_last_kind == OP_KIND_STEP) begin
          step_first = model.op_apply_first;
          step_last = model.op_apply_last;
          wait_for_skips(-1, -1);
        end
      end
      if (seed_open && model.tick > seed_last + SNAP_ARRIVAL_LAST) seed_open = 1'b0;
    endfunction

    // clk_sys ran again after a gap. A reload after a clk_ref outage brings the primary to the
    // secondary, so the lag that the first usable pair would show is gone.
    function void sys_restart(real gap_ns);
      wait_for_skips(sys_tick, model.tick);
      if (gap_ns > RELOAD_GAP_NS && !ref_in_reset && !ref_declared) begin
        foreach (candidates[i]) candidates[i].lag_armed = 1'b0;
        note($sformatf("clk_sys restart after %.1f ns reloads the primary", gap_ns));
      end
    endfunction

    function void sys_reset();
      foreach (candidates[i]) candidates[i].reset();
      while (candidates.size() > 1) void'(candidates.pop_back());
      requested_secondary = 1'b0;
      sys_in_reset = 1'b1;
    endfunction

    //
    // Scoreboard, every clk_sys cycle outside the clk_sys reset
    //
    function void sys_edge(logic [5:0] status, logic valid);
      fo_state_e view;
      string first_failure;
      wtb_fo_candidate alive[$];
      cycle++;
      sys_in_reset = 1'b0;
      if (sys_time > 0.0 && $realtime - sys_time > RESTART_GAP_CYCLES * SYS_PERIOD_NS)
        sys_restart($realtime - sys_time);
      sys_time = $realtime;
      sys_tick = model.tick;
      follow_seed();
      if (!enabled) return;

      // a switch written on the bus
      if (model.requested_secondary != requested_secondary) begin
        requested_secondary = model.requested_secondary;
        // the transfer completed at the previous edge
        manual_request(requested_secondary, cycle - 1, 1'b0, last_tick);
      end

      view = fo_state_of(status);
      if (trace && status != previous_status) note($sformatf("tb_status %b, tb_valid %0d", status, valid));
      previous_status = status;
      if (cycle < quiet_until) return;
      if (cycle == quiet_until) begin
        foreach (candidates[i]) begin
          candidates[i].pending.delete();
          candidates[i].shown = view_of_state(candidates[i].state);
          candidates[i].last_view = candidates[i].shown;
        end
      end
      checks++;
      if (view == FO_ILLEGAL) begin
        fail($sformatf("tb_status %b is no controller state", status));
        return;
      end
      first_failure = "";
      foreach (candidates[i]) begin
        string message;
        message = judge(candidates[i], view);
        if (message == "") alive.push_back(candidates[i]);
        else if (first_failure == "") first_failure = {candidates[i].label, ": ", message};
      end
      if (alive.size() == 0) begin
        fail(first_failure);
        // Carry on from the model's own state once the output has had time to reach it, so one
        // mismatch is reported once.
        while (candidates.size() > 1) void'(candidates.pop_back());
        candidates[0].pending.delete();
        candidates[0].shown = view_of_state(candidates[0].state);
        candidates[0].last_view = candidates[0].shown;
        quiet_until = cycle + 2 * SLOT_TICKS * TICK_CYCLES_MAX;
      end else begin
        if (alive.size() < candidates.size()) dropped += candidates.size() - alive.size();
        candidates = alive;
      end

      check_both_bad(status, valid);
    endfunction

    function void note_latency(expect_t item, fo_state_e view);
      longint latency;
      if (view == FO_PRIMARY && item.origin == FROM_SETTLE) return;
      latency = cycle - item.base;
      if (!latency_min.exists(item.origin) || latency < latency_min[item.origin]) latency_min[item.origin] = latency;
      if (!latency_max.exists(item.origin) || latency > latency_max[item.origin]) latency_max[item.origin] = latency;
    endfunction

    // The output against one reading; returns an empty string when they agree
    function string judge(wtb_fo_candidate c, fo_state_e view);
      if (view == c.shown) begin
        if (c.pending.size() > 0 && cycle > c.pending[0].last)
          return $sformatf("%s still shown in cycle %0d, expected %s by cycle %0d after %s", view.name(), cycle,
                           c.pending[0].view.name(), c.pending[0].last, c.pending[0].cause);
        return "";
      end
      foreach (c.pending[i]) begin
        if (c.pending[i].view == view) begin
          if (cycle < c.pending[i].first)
            return $sformatf("%s shown in cycle %0d, not before cycle %0d after %s", view.name(), cycle,
                             c.pending[i].first, c.pending[i].cause);
          note_latency(c.pending[i], view);
          for (int j = 0; j <= i; j++) void'(c.pending.pop_front());
          c.shown = view;
          if (c.pending.size() > 0 && c.pending[0].chained) begin
            c.pending[0].first = cycle + CHAIN_FIRST;
            c.pending[0].last = cycle + CHAIN_LAST;
            c.pending[0].base = cycle;
          end
          return "";
        end
      end
      return $sformatf("moved from %s to %s in cycle %0d, model in %s", c.shown.name(), view.name(), cycle,
                       c.state.name());
    endfunction

    // both_bad and tb_valid where clk_ref is surely away or surely back. A mismatch is reported
    // at its first cycle in each outage and counted in every cycle.
    function bit ref_away_sure();
      longint silent;
      silent = (last_edge_cycle < 0) ? 0 : cycle - last_edge_cycle;
      return (ref_in_reset || ref_declared) && outage_begin_cycle >= 0 &&
          cycle - outage_begin_cycle > OUTAGE_SETTLE_CYCLES && silent > OUTAGE_SETTLE_CYCLES;
    endfunction

    function bit ref_back_sure();
      longint silent;
      silent = (last_edge_cycle < 0) ? 0 : cycle - last_edge_cycle;
      return !ref_in_reset && !ref_declared && silent < 10 &&
          (outage_end_cycle < 0 || cycle - outage_end_cycle > OUTAGE_SETTLE_CYCLES +
           longint'(RESEED_TICKS_MAX + reseed_wait_ticks) * TICK_CYCLES_MAX);
    endfunction

    function void check_both_bad(logic [5:0] status, logic valid);
      bit surely_away;
      bit surely_back;
      surely_away = ref_away_sure();
      surely_back = ref_back_sure();
      if (vote_distrust_possible) return;
      if (!status[ON_SECONDARY]) begin
        both_bad_checks++;
        if (status[BOTH_BAD]) output_mismatch("both_bad set on the primary");
        if (surely_away && !valid)
          output_mismatch($sformatf("tb_valid low on the primary %0d cycles into a clk_ref %s", cycle - outage_begin_cycle,
                                    ref_in_reset ? "reset" : "loss"));
      end else if (surely_away) begin
        both_bad_checks++;
        if (!status[BOTH_BAD]) output_mismatch("both_bad clear on the secondary while clk_ref is away");
        if (valid) output_mismatch("tb_valid high on the secondary while clk_ref is away");
      end else if (surely_back) begin
        both_bad_checks++;
        if (status[BOTH_BAD]) output_mismatch("both_bad set on the secondary while clk_ref runs");
      end
    endfunction

    function void output_mismatch(string message);
      mismatch_cycles++;
      if (mismatch_outage != outage_begin_cycle) begin
        mismatch_outage = outage_begin_cycle;
        fail(message);
      end else begin
        errors++;
      end
    endfunction

    function void report();
      string line;
      line = "";
      foreach (moves[m]) line = {line, $sformatf(" %s %0d", m.name(), moves[m])};
      $display("failover model: %0d checks, %0d errors, %0d forks, %0d readings dropped, %0d outages, %0d both_bad checks",
               checks, errors, forks, dropped, outages, both_bad_checks);
      $display("failover model moves:%s", line);
      $display("failover model: %0d pairs judged for the lag after an outage, %0d band excursions, %0d open",
               lags_judged, excursions, excursions_open);
      if (mismatch_cycles > 0) $display("failover model: both_bad or tb_valid wrong in %0d cycles", mismatch_cycles);
      foreach (latency_min[o])
        $display("failover model: moves from %s shown %0d to %0d cycles after their origin", o.name(),
                 latency_min[o], latency_max[o]);
    endfunction
  endclass

endpackage

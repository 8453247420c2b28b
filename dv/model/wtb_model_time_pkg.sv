// Output time model and its scoreboard, compared with tb_time in every clk_sys cycle
package wtb_model_time_pkg;
  timeunit 1ns; timeprecision 1ps;

  import wtb_model_pkg::*;

  localparam int ON_SECONDARY = 0;
  localparam int BOTH_BAD = 1;
  localparam int GUARD_HOLD = 2;
  localparam int DECAYING = 3;
  localparam int LOCKOUT = 4;
  localparam int HOLDOVER = 5;

  // Windows in clk_sys cycles for events the model knows only to within a few ticks. A tick is
  // observed 2 to 3 cycles after its edge and the output pipeline adds 9, and an operation is
  // applied 2 ticks after clk_ref sees the request.
  localparam int INC_WINDOW = 40;
  localparam int SLEW_STEP_WINDOW = 70;
  localparam int OP_WINDOW = 96;
  // An operation reaches clk_ref through a synchronizer and is applied two ticks after that, so
  // a clk_ref reset within two ticks of its acceptance always drops it. A later reset may meet it
  // after its apply tick.
  localparam int OP_DROP_CYCLES = 16;
  // clk_sys sees the clk_ref reset through its synchronizer, and the output pipeline adds 9
  localparam int SLEW_STOP_CYCLES = 24;
  localparam int RESTART_CYCLES = 16;
  // the interpolator reaches its clamp at most 8 cycles after a tick (21 ns of secondary increment
  // over the smallest valid PRI_INC), and the output pipeline adds 9
  localparam int FREEZE_CYCLES = 17;
  // a rate interval starts one tick after tb_valid rises, past the first interpolator load
  localparam int VALID_SETTLE_CYCLES = 16;
  // the secondary applies an operation a few ticks after the primary and runs its slew per tick
  localparam int SECONDARY_OP_CYCLES = 512;
  // two slots of clk_sys cycles at 3% fast, for a load that the secondary takes at a slot boundary
  localparam int SECONDARY_LOAD_CYCLES = 2 * 7600;
  // The re-phase tick starts the settle state, which leaves for lockout once the reloaded primary
  // is valid. Seen at the output, that is five cycles after the new tick's first interpolator value.
  localparam int SETTLE_CYCLES = 5;
  // cycles after an anchor away from a switch in which the decay may be paused or running
  localparam int ANCHOR_RELAX_CYCLES = 8;

  typedef enum int {
    SLEW_NONE,
    SLEW_PENDING,
    SLEW_RUNNING,
    SLEW_ENDING,
    SLEW_STOPPING
  } slew_state_e;

  // Cover points of the time model
  typedef enum int {
    EV_STEP,
    EV_STEP_IN_DECAY,
    EV_SLEW_DONE,
    EV_SLEW_IN_DECAY,
    EV_DECAY_DONE,
    EV_INCREMENT_CHANGE,
    EV_RATE_PRIMARY,
    EV_RATE_PRIMARY_SLEWING,
    EV_RATE_SECONDARY,
    EV_RATE_SECONDARY_SLEWING,
    EV_LOCKOUT_TIMED,
    EV_CLAMPED,
    EV_CLAMPED_DECAYING,
    EV_FROZEN,
    EV_INTERP_CLAMP_HELD,
    EV_INTERP_DECAY,
    EV_HOLD_CORRECTION,
    EV_PRIMARY_TO_HOLDOVER,
    EV_HOLDOVER_TO_LOCKOUT,
    EV_LOCKOUT_TO_READY,
    EV_LOCKOUT_TO_HOLDOVER,
    EV_READY_TO_PRIMARY,
    EV_READY_TO_HOLDOVER
  } time_event_e;

  // A sample at the start of a rate interval
  typedef struct {
    bit          open;
    logic [95:0] time_value;
    real         crystal_ns;
    real         increment_sum_ns;
    bit          slewing;
    bit          slew_in_decay;
    bit          on_secondary;
    bit          held;
    logic [95:0] held_value;
  } interval_t;

  // Output phase against the crystal across a clk_sys stall, where tb_valid fell after the restart
  // and where it rose again
  typedef struct {
    bit     open;
    real    phase_ns;
    longint restart_cycle;
    longint drop_cycle;
    longint seed_cycle;
    longint rise_cycle;
    int     rises;
  } stall_episode_t;

  // Failover controller states as tb_status shows them
  typedef enum int {
    FO_PRIMARY,
    FO_HOLDOVER,
    FO_LOCKOUT,
    FO_READY,
    FO_ILLEGAL
  } fo_state_e;

  // Moves of the controller, in the order of their cover points. Holdover to ready is legal for a
  // lockout of 0, but a commit refuses that lockout, so the move has no cover point.
  localparam int FO_MOVES = 6;

  function automatic int transition_of(fo_state_e from, fo_state_e to);
    case ({from, to})
      {FO_PRIMARY, FO_HOLDOVER}: return 0;
      {FO_HOLDOVER, FO_LOCKOUT}: return 1;
      {FO_LOCKOUT, FO_READY}: return 2;
      {FO_LOCKOUT, FO_HOLDOVER}: return 3;
      {FO_READY, FO_PRIMARY}: return 4;
      {FO_READY, FO_HOLDOVER}: return 5;
      default: return -1;
    endcase
  endfunction

  function automatic string transition_name(int move);
    time_event_e kind;
    kind = time_event_e'(int'(EV_PRIMARY_TO_HOLDOVER) + move);
    return kind.name();
  endfunction

  function automatic fo_state_e fo_state_of(logic [5:0] status);
    if (!status[ON_SECONDARY]) return (status[LOCKOUT] || status[HOLDOVER]) ? FO_ILLEGAL : FO_PRIMARY;
    if (status[LOCKOUT] && status[HOLDOVER]) return FO_ILLEGAL;
    if (status[HOLDOVER]) return FO_HOLDOVER;
    if (status[LOCKOUT]) return FO_LOCKOUT;
    return FO_READY;
  endfunction

  // Clock edge of a reference tick, in clk_sys cycles of the scoreboard
  typedef struct {
    longint tick;
    longint cycle;
  } tick_edge_t;

  // One reading of the interpolator and the offset that fits the output so far. The source is
  // followed relative to the output at the last anchor, so only its shape is known, not its
  // absolute value.
  typedef struct {
    bit          loaded;
    bit          distance_known;
    bit          clamped;
    bit          free_run;
    logic [95:0] source;
    logic [95:0] base;
    logic [95:0] distance;
    logic [95:0] increment;
    int          cycles;
    longint      tick;
    int          sign;
    int          pause;
  } interp_hypothesis_t;

  // Interpolator and output offset on the secondary, checked cycle by cycle. The secondary time
  // of a tick is the clamp of the tick before, so a tick's distance to its clamp is learned at the
  // next load and must then hold for every tick until the servo, a load or an operation may change
  // the increment. Each hypothesis is one choice of the unknowns (observation cycle of a tick,
  // sign of the offset, whether the increment changed), and the output must fit at least one.
  class wtb_interp_tracker;
    // Output cycles from the clk_ref edge of a tick to the first cycle of its interpolation, as the
    // testbench counts them: the observation 2 to 3 cycles after the edge, the output pipeline and
    // the cycle that still shows the previous tick. The width is the specification's, the position
    // was measured on the design.
    int load_first = 13;
    int load_last = 14;
    // decay pause after an event
    int pause_cycles = 4;
    localparam int MAX_HYPOTHESES = 32;
    // the bundle of slot position 43 carries hold_corr_valid, and the interpolator then holds its
    // load value for four cycles
    localparam int HOLD_CORRECTION_TICK = 43;
    localparam int HOLD_CORRECTION_CYCLES = 4;

    interp_hypothesis_t hypotheses[$];
    tick_edge_t         edges[$];
    bit                 active;
    bit                 trace;
    int                 switches_judged;
    logic [95:0]        previous_time;

    // results
    longint exact_cycles;
    longint clamped_cycles;
    longint decay_cycles;
    int     clamp_loads;
    int     corrections;
    // set for the cycle just checked
    bit     clamp_held;
    bit     correction_seen;
    int     anchors;
    int     mismatches;
    longint out_of_clamp;
    string  last_error;

    function new();
      trace = $test$plusargs("interp_trace");
      active = 1'b0;
      switches_judged = 0;
      exact_cycles = 0;
      clamped_cycles = 0;
      clamp_loads = 0;
      decay_cycles = 0;
      corrections = 0;
      anchors = 0;
      mismatches = 0;
      out_of_clamp = 0;
    endfunction

    function void ref_tick(longint tick, longint cycle);
      tick_edge_t edge_now;
      edge_now.tick = tick;
      edge_now.cycle = cycle;
      edges.push_back(edge_now);
      if (trace && active) $display("interp: tick %0d edge in cycle %0d", tick, cycle);
      if (edges.size() > 16) void'(edges.pop_front());
    endfunction

    function bit edge_of(longint tick, output longint cycle);
      foreach (edges[i])
        if (edges[i].tick == tick) begin
          cycle = edges[i].cycle;
          return 1'b1;
        end
      return 1'b0;
    endfunction

    // Anchor on the output of this cycle, with nothing known of the interpolator phase
    function void anchor(logic [95:0] time_value, longint cycle, logic [95:0] increment, int pause);
      interp_hypothesis_t h;
      h.loaded = 1'b0;
      h.distance_known = 1'b0;
      h.clamped = 1'b0;
      h.free_run = 1'b0;
      h.source = '0;
      h.base = '0;
      h.distance = '0;
      h.increment = increment;
      h.cycles = 0;
      h.sign = 0;
      h.pause = pause;
      hypotheses.delete();
      // the last tick whose load may already be in the output, or the one before it
      h.tick = -1;
      foreach (edges[i])
        if (edges[i].cycle + load_first <= cycle) h.tick = edges[i].tick;
      if (h.tick < 0) begin
        active = 1'b0;
        return;
      end
      hypotheses.push_back(h);
      begin
        longint edge_cycle;
        if (edge_of(h.tick, edge_cycle) && cycle < edge_cycle + load_last) begin
          h.tick = h.tick - 1;
          hypotheses.push_back(h);
        end
      end
      previous_time = time_value;
      active = 1'b1;
      anchors++;
      if (trace) $display("interp: anchor in cycle %0d, pause %0d, %0d hypotheses from tick %0d", cycle, pause,
                          hypotheses.size(), hypotheses[0].tick);
    endfunction

    function void stop();
      active = 1'b0;
      hypotheses.delete();
    endfunction

    // The failback cycle still shows the interpolator, with no offset move
    function bit failback_edge(logic [95:0] time_value, longint cycle, logic [95:0] pri_inc,
                               logic [95:0] pri_inc_other, logic [95:0] slew_step, logic [95:0] slew_step_other,
                               bit relaxed, logic [95:0] distance_low, logic [95:0] distance_high);
      bit fits;
      fits = cycle_edge(time_value, cycle, 1'b0, 1'b0, pri_inc, pri_inc_other, slew_step, slew_step_other, relaxed,
                        distance_low, distance_high);
      stop();
      return fits;
    endfunction

    // Offset move of a cycle: toward zero by the slew step while the source advanced by at least
    // PRI_INC, the exact remainder in the cycle whose output no longer shows decaying
    function bit offset_fits(ref interp_hypothesis_t h, input logic [95:0] source_advance,
                             input logic [95:0] move, input bit decaying_before, input bit decaying_now,
                             input logic [95:0] pri_inc, input logic [95:0] slew_step,
                             input logic [95:0] slew_step_other, input bit relaxed);
      logic [95:0] magnitude;
      int sign;
      bit may_move;
      if (!decaying_before) return move == '0 && (!decaying_now || relaxed);
      may_move = (h.pause == 0 && source_advance >= pri_inc) || relaxed;
      if (move == '0) return !may_move || relaxed ? decaying_now : 1'b0;
      if (!may_move) return 1'b0;
      // the offset moves against its own sign
      sign = move[95] ? 1 : -1;
      if (h.sign != 0 && sign != h.sign) return 1'b0;
      magnitude = move[95] ? -move : move;
      if (decaying_now) begin
        if (magnitude != slew_step && !(relaxed && magnitude == slew_step_other)) return 1'b0;
      end else begin
        if (magnitude > slew_step && !(relaxed && magnitude <= slew_step_other)) return 1'b0;
      end
      h.sign = decaying_now ? sign : 0;
      return 1'b1;
    endfunction

    // First cycle of a new tick, with the source unknown until the caller sets it
    function void start_tick(ref interp_hypothesis_t h, input logic [95:0] step, input bit free_run);
      h.tick = h.tick + 1;
      h.loaded = 1'b0;
      h.clamped = 1'b0;
      h.free_run = free_run;
      h.cycles = 1;
      h.increment = step;
    endfunction

    // Successors of one hypothesis that fit the output advance of this cycle. The cycle that
    // observes a tick still shows the previous tick's value or its clamp, and the new tick's value
    // I(n) starts in the cycle after it with n = 1, which is the cycle called the load here.
    function void advance_one(interp_hypothesis_t h, logic [95:0] advance, longint cycle, bit decaying_before,
                              bit decaying_now, logic [95:0] pri_inc, logic [95:0] pri_inc_other,
                              logic [95:0] slew_step, logic [95:0] slew_step_other, bit relaxed,
                              bit change_allowed, ref interp_hypothesis_t out[$]);
      longint edge_cycle;
      bit may_load;
      bit must_load;
      logic [95:0] increments[$];
      may_load = 1'b0;
      must_load = 1'b0;
      if (edge_of(h.tick + 1, edge_cycle)) begin
        if (cycle > edge_cycle + load_last) return;
        may_load = cycle >= edge_cycle + load_first;
        must_load = cycle == edge_cycle + load_last;
      end
      // the increment of the new tick is the PRI_INC seen at the tick before
      increments.push_back(h.increment);
      if (pri_inc_other != h.increment) increments.push_back(pri_inc_other);
      for (int load = 0; load <= 1; load++) begin
        if (load == 1 && !may_load) continue;
        if (load == 0 && must_load) continue;
        for (int choice = 0; choice < (load == 1 ? increments.size() : 1); choice++) begin
          logic [95:0] step;
          logic [95:0] source_advances[$];
          logic [95:0] moves[$];
          bit          exact;
          logic [95:0] exact_advance;
          step = increments[choice];

          // the source advance the model predicts, where it knows it
          exact = 1'b0;
          if (h.free_run && load == 0) begin
            // a tick with a holdover correction holds its load value up to n = 4, then runs
            if (h.cycles < HOLD_CORRECTION_CYCLES && advance != '0) continue;
            exact = 1'b1;
            exact_advance = advance;
          end else if (h.loaded && h.distance_known) begin
            logic [95:0] clamp;
            logic [95:0] running;
            clamp = h.base + h.distance;
            exact = 1'b1;
            if (load == 1) begin
              exact_advance = clamp + (h.distance < step ? h.distance : step) - h.source;
            end else begin
              running = h.base + 96'(h.cycles + 1) * h.increment;
              exact_advance = (($signed(running - clamp) > 0) ? clamp : running) - h.source;
            end
          end else if (load == 0 && h.clamped) begin
            exact = 1'b1;
            exact_advance = '0;
          end

          // candidate splits of the output advance into source and offset
          if (exact) begin
            source_advances.push_back(exact_advance);
            moves.push_back(advance - exact_advance);
          end else begin
            source_advances.push_back(advance);
            moves.push_back('0);
            if (decaying_before) begin
              for (int sign = -1; sign <= 1; sign += 2) begin
                logic [95:0] step_move;
                if (h.sign != 0 && sign != h.sign) continue;
                step_move = sign > 0 ? -slew_step : slew_step;
                source_advances.push_back(advance - step_move);
                moves.push_back(step_move);
                if (relaxed && slew_step_other != slew_step) begin
                  step_move = sign > 0 ? -slew_step_other : slew_step_other;
                  source_advances.push_back(advance - step_move);
                  moves.push_back(step_move);
                end
              end
              // the last move of the decay while the source runs on
              if (!decaying_now && load == 0) begin
                source_advances.push_back(h.increment);
                moves.push_back(advance - h.increment);
              end
            end
          end

          foreach (moves[m]) begin
            interp_hypothesis_t next;
            logic [95:0] source_advance;
            bit fits;
            source_advance = source_advances[m];
            next = h;
            next.pause = (h.pause > 0) ? h.pause - 1 : 0;
            if ($signed(source_advance) < 0) continue;
            if (h.free_run) begin
              fits = 1'b1;
            end else if (exact) begin
              fits = offset_fits(next, source_advance, moves[m], decaying_before, decaying_now, pri_inc, slew_step,
                                 slew_step_other, relaxed);
            end else if (load == 1) begin
              // an unknown load value; the last move of the decay cannot be told apart from it
              fits = (!decaying_now && decaying_before) || offset_fits(next, source_advance, moves[m],
                  decaying_before, decaying_now, pri_inc, slew_step, slew_step_other, relaxed);
              if (fits && h.loaded) begin
                next.distance = h.source + source_advance - step - h.base;
                next.distance_known = 1'b1;
              end
            end else begin
              fits = source_advance <= h.increment && offset_fits(next, source_advance, moves[m], decaying_before,
                  decaying_now, pri_inc, slew_step, slew_step_other, relaxed);
              if (fits && source_advance != h.increment) begin
                next.clamped = 1'b1;
                if (h.loaded) begin
                  next.distance = h.source + source_advance - h.base;
                  next.distance_known = 1'b1;
                end
              end
            end
            if (!fits) continue;
            next.source = h.source + source_advance;
            if (load == 1 && h.free_run) begin
              // the tick whose load carries the base correction: the offset takes it up, by an
              // amount the model does not know, so the source is followed afresh from here
              start_tick(next, step, 1'b0);
              next.distance_known = 1'b0;
              next.sign = 0;
              next.pause = pause_cycles;
              out.push_back(next);
            end else if (load == 1) begin
              start_tick(next, step, 1'b0);
              next.base = next.source - step;
              next.loaded = 1'b1;
              out.push_back(next);
              if (change_allowed && next.distance_known) begin
                next.distance_known = 1'b0;
                out.push_back(next);
              end
            end else begin
              next.cycles = h.cycles + 1;
              if (next.loaded && next.distance_known && next.source == next.base + next.distance) next.clamped = 1'b1;
              out.push_back(next);
            end
          end

          // the bundle of this tick may carry a holdover correction: the source stays at the load
          // value, so this cycle shows the jump to it and the next three hold
          if (load == 1 && !h.free_run && ((h.tick + 1) % SLOT_TICKS == HOLD_CORRECTION_TICK || relaxed) &&
              !advance[95] && (!h.loaded || !h.distance_known || advance == h.base + h.distance - h.source)) begin
            interp_hypothesis_t corrected;
            corrected = h;
            start_tick(corrected, step, 1'b1);
            corrected.distance_known = 1'b0;
            corrected.pause = (h.pause > 0) ? h.pause - 1 : 0;
            corrected.source = h.source + advance;
            out.push_back(corrected);
          end
        end
      end
    endfunction

    // The increment of a tick may change at a load with a SEC_INC change (slot position 4), at the
    // feed-forward of a PRI_INC change (7), at a base correction (44) and at a new trim (45)
    function bit increment_may_change(longint tick);
      int position;
      position = int'((tick + 1) % SLOT_TICKS);
      return position == 4 || position == 7 || position == 44 || position == 45;
    endfunction

    // One clk_sys cycle on the secondary; returns 0 when no hypothesis fits the output
    function bit cycle_edge(logic [95:0] time_value, longint cycle, bit decaying_before, bit decaying_now,
                            logic [95:0] pri_inc, logic [95:0] pri_inc_other, logic [95:0] slew_step,
                            logic [95:0] slew_step_other, bit relaxed, logic [95:0] distance_low,
                            logic [95:0] distance_high);
      interp_hypothesis_t next_set[$];
      logic [95:0] advance;
      advance = time_value - previous_time;
      previous_time = time_value;
      foreach (hypotheses[i]) begin
        interp_hypothesis_t produced[$];
        advance_one(hypotheses[i], advance, cycle, decaying_before, decaying_now, pri_inc, pri_inc_other, slew_step,
                    slew_step_other, relaxed, relaxed || increment_may_change(hypotheses[i].tick + 1), produced);
        foreach (produced[p]) begin
          bit duplicate;
          duplicate = 1'b0;
          // a reading whose tick increment lies outside SEC_INC plus or minus the servo clamp is
          // no reading of the design, because the trim never leaves the clamp
          if (!relaxed && produced[p].distance_known &&
              (produced[p].distance < distance_low || produced[p].distance > distance_high)) begin
            out_of_clamp++;
            continue;
          end
          foreach (next_set[q]) if (same(next_set[q], produced[p])) duplicate = 1'b1;
          if (!duplicate && next_set.size() < MAX_HYPOTHESES) next_set.push_back(produced[p]);
        end
      end
      if (trace)
        $display("interp: cycle %0d advance %h decaying %0d%0d hypotheses %0d -> %0d", cycle, advance,
                 decaying_before, decaying_now, hypotheses.size(), next_set.size());
      if (next_set.size() == 0) begin
        mismatches++;
        last_error = $sformatf("output advance %h (%.4f ns) fits no interpolator state, %0d were open", advance,
                               time_to_ns(advance), hypotheses.size());
        if (trace) foreach (hypotheses[i]) $display("interp:   was %p", hypotheses[i]);
        return 1'b0;
      end
      // a load right after an exact clamp that kept the output where the clamp held it
      clamp_held = 1'b0;
      if (all_exact() && all_clamped()) begin
        bit all_loaded;
        all_loaded = 1'b1;
        foreach (next_set[i]) if (next_set[i].cycles != 1 || !next_set[i].loaded) all_loaded = 1'b0;
        if (all_loaded) begin
          clamp_held = 1'b1;
          clamp_loads++;
        end
      end
      begin
        bit was_correction;
        was_correction = all_free();
        hypotheses = next_set;
        correction_seen = all_free() && !was_correction;
        if (correction_seen) corrections++;
      end
      if (all_exact()) begin
        exact_cycles++;
        if (all_clamped()) clamped_cycles++;
        if (decaying_before) decay_cycles++;
      end
      return 1'b1;
    endfunction

    // Every open reading knows its load value and clamp
    function bit all_exact();
      foreach (hypotheses[i])
        if (!hypotheses[i].loaded || !hypotheses[i].distance_known || hypotheses[i].free_run) return 1'b0;
      return hypotheses.size() > 0;
    endfunction

    function bit all_clamped();
      foreach (hypotheses[i]) if (!hypotheses[i].clamped) return 1'b0;
      return hypotheses.size() > 0;
    endfunction

    function bit all_free();
      foreach (hypotheses[i]) if (!hypotheses[i].free_run) return 1'b0;
      return hypotheses.size() > 0;
    endfunction

    function bit same(interp_hypothesis_t a, interp_hypothesis_t b);
      return a.loaded == b.loaded && a.distance_known == b.distance_known && a.clamped == b.clamped &&
          a.free_run == b.free_run && a.source == b.source && a.base == b.base &&
          (!a.distance_known || a.distance == b.distance) && a.increment == b.increment && a.cycles == b.cycles &&
          a.tick == b.tick && a.sign == b.sign && a.pause == b.pause;
    endfunction

  endclass

  // The primary time exactly, cycle by cycle, and the rate against the crystal
  class wtb_time_scoreboard;
    wtb_model model;

    int     checks;
    int     errors;
    int     reported;
    longint cycle;

    // exact track of the output on the primary
    bit          anchored;
    logic [95:0] expected;
    logic [95:0] previous_time;
    logic [5:0]  previous_status;
    bit          previous_valid;
    logic [95:0] increment;
    logic [95:0] increment_next;
    longint      increment_deadline;
    longint      anchor_cycle;
    logic [39:0] model_increment;
    logic [39:0] model_sec_inc;
    logic [31:0] model_servo_clamp;
    int          restart_countdown;
    int          valid_cycles;

    // slew of the primary and its step per cycle
    slew_state_e slew_state;
    bit          slew_negative;
    logic [95:0] slew_remaining;
    longint      slew_deadline;
    logic [95:0] slew_step;
    logic [95:0] slew_step_next;
    longint      slew_step_deadline;
    logic [95:0] model_slew_step;
    // a slew ended by a clk_ref reset: addends until the primary sees the reset, none after
    longint      slew_stop_deadline;
    bit          slew_stop_seen;

    // step waiting for its apply tick
    bit          step_pending;
    bit          step_optional;
    logic [95:0] step_amount;
    longint      step_deadline;
    int          op_serial;

    // output offset decay on the primary
    int          decay_sign;
    logic [95:0] decay_sum;

    // results
    longint exact_cycles;
    int     steps_seen;
    int     slews_done;
    int     decays_done;
    real    max_offset_ns;
    real    last_offset_ns;
    int     increment_changes;

    // failover states and the lockout length in observed slot ticks
    fo_state_e fo_state;
    longint    lockout_start_tick;
    int        lockout_slots;
    int        lockouts_timed;
    int        moves_timed;
    int        transitions[FO_MOVES];
    int        failbacks_judged;
    // trim of the secondary increment, learned from the interpolator
    longint    trims_seen;
    longint    secondary_trim;

    // cycles held by the monotonic guard
    longint      guard_cycles;

    // both sources distrusted: the interpolator freezes at its clamp
    bit          frozen;
    int          frozen_cycles;
    int          freezes;
    // clk_ref surely away or surely running, set by the testbench from the failover model
    bit          ref_away;
    bit          ref_back;
    // the vote may distrust the secondary, which returns the controller to the primary from
    // holdover and lockout as well
    bit          vote_distrust_possible;
    int          still_cycles;
    int          running_distrusts;

    // phase across a clk_sys stall
    stall_episode_t episode;
    int        episodes_judged;
    real       max_episode_lag_ns;

    // rate against the crystal
    interval_t interval;
    real       slot_ns;
    int        rate_checks;
    int        slew_in_decay_checks;
    int        held_checks;
    real       max_rate_error_ns;

    bit        trace;

    // interpolator and offset on the secondary
    wtb_interp_tracker interp;
    longint    relax_until;
    int        relax_countdown;
    bit        previous_on_secondary;

    // clk_ref edges not yet placed among the clk_sys edges
    realtime    sys_edge_time;
    longint     pending_ticks[$];
    realtime    pending_times[$];

    covergroup cg_time_model with function sample (time_event_e kind);
      cp_kind : coverpoint kind {bins kind[] = {[EV_STEP : EV_READY_TO_HOLDOVER]};}
    endgroup

    function new(wtb_model handle);
      cg_time_model = new();
      model = handle;
      interp = new();
      relax_until = -1;
      relax_countdown = 0;
      previous_on_secondary = 1'b0;
      sys_edge_time = -1.0;
      trace = $test$plusargs("time_trace");
      checks = 0;
      errors = 0;
      reported = 0;
      cycle = 0;
      exact_cycles = 0;
      steps_seen = 0;
      slews_done = 0;
      increment_changes = 0;
      decays_done = 0;
      max_offset_ns = 0.0;
      last_offset_ns = 0.0;
      rate_checks = 0;
      slew_in_decay_checks = 0;
      held_checks = 0;
      max_rate_error_ns = 0.0;
      lockouts_timed = 0;
      moves_timed = 0;
      failbacks_judged = 0;
      trims_seen = 0;
      secondary_trim = 0;
      freezes = 0;
      ref_away = 1'b0;
      ref_back = 1'b0;
      still_cycles = 0;
      running_distrusts = 0;
      guard_cycles = 0;
      episode.open = 1'b0;
      episodes_judged = 0;
      max_episode_lag_ns = 0.0;
      slot_ns = real'(SLOT_TICKS) * REF_PERIOD_NS;
      op_serial = handle.op_serial;
      sys_reset();
    endfunction

    function void fail(string message);
      errors++;
      reported++;
      if (reported <= 20) $display("ASSERTION FAILED: time model: %s at %0t", message, $realtime);
      if (reported == 20) $display("time model: further mismatches are counted, not printed");
    endfunction

    // clk_sys reset: the primary restarts from its first load and any slew is cancelled
    function void sys_reset();
      anchored = 1'b0;
      previous_valid = 1'b0;
      previous_status = '0;
      model_increment = model.pri_inc();
      model_sec_inc = {model.active[cfg_index(A_SEC_INC_HI)][7:0], model.active[cfg_index(A_SEC_INC_LO)]};
      model_servo_clamp = model.active[cfg_index(A_SERVO_CLAMP)];
      increment = 96'(model_increment);
      increment_deadline = -1;
      anchor_cycle = -1;
      model_slew_step = model.pri_slew_step();
      slew_step = model_slew_step;
      slew_step_deadline = -1;
      slew_state = SLEW_NONE;
      step_pending = 1'b0;
      step_optional = 1'b0;
      decay_sign = 0;
      decay_sum = '0;
      restart_countdown = 0;
      valid_cycles = 0;
      interval.open = 1'b0;
      fo_state = FO_PRIMARY;
      lockout_start_tick = -1;
      frozen = 1'b0;
      still_cycles = 0;
      interp.stop();
      previous_on_secondary = 1'b0;
    endfunction

    // A reference tick at its clk_ref edge. The design samples a tick at the first clk_sys edge
    // after its own, so a clk_sys edge at the same time counts as the one before it. The two
    // always blocks of the testbench run in either order at such a time, so a tick is placed
    // only once that clk_sys edge has been counted.
    function void ref_tick(longint tick);
      // the first snapshot after a clk_ref reset that follows the restart seeds the secondary
      if (episode.open && episode.restart_cycle >= 0 && episode.seed_cycle < 0 && tick == SNAP_TICKS)
        episode.seed_cycle = cycle;
      if (sys_edge_time == $realtime) begin
        interp.ref_tick(tick, cycle);
      end else begin
        pending_ticks.push_back(tick);
        pending_times.push_back($realtime);
      end
    endfunction

    // Ticks whose clk_ref edge came before this clk_sys edge or at the same time
    function void place_ticks();
      foreach (pending_ticks[i])
        interp.ref_tick(pending_ticks[i], (pending_times[i] == sys_edge_time) ? cycle : cycle - 1);
      pending_ticks.delete();
      pending_times.delete();
    endfunction

    // clk_sys sees clk_ref in reset: the primary ends its slew, and an operation still waiting for
    // its apply tick is dropped
    function void ref_reset();
      // an operation accepted in the last cycle is not yet known here
      follow_model();
      if (step_pending) begin
        if (cycle - (step_deadline - OP_WINDOW) < OP_DROP_CYCLES) step_pending = 1'b0;
        else step_optional = 1'b1;
      end
      if (slew_state == SLEW_PENDING && cycle - (slew_deadline - OP_WINDOW) < OP_DROP_CYCLES)
        slew_state = SLEW_NONE;
      if (slew_state == SLEW_PENDING || slew_state == SLEW_RUNNING || slew_state == SLEW_ENDING) begin
        slew_stop_seen = slew_state != SLEW_PENDING;
        slew_stop_deadline = cycle + SLEW_STOP_CYCLES;
        slew_state = SLEW_STOPPING;
      end
      // the tick count restarts, so a running lockout is not timed
      lockout_start_tick = -1;
      // clk_ref runs on the reset configuration until its first slot boundary
      relax_until = cycle + SECONDARY_LOAD_CYCLES;
    endfunction

    // clk_sys stopped and restarted: the output may hold its stale value for a while. A pending
    // step may land while the output is not followed, and the next anchor then already holds it.
    function void sys_restart();
      if (episode.open && episode.restart_cycle < 0) episode.restart_cycle = cycle + 1;
      if (step_pending) step_optional = 1'b1;
      restart_countdown = RESTART_CYCLES;
      anchored = 1'b0;
      interval.open = 1'b0;
    endfunction

    // Configuration and operations from the model
    function void follow_model();
      logic [39:0] sec_inc_now;
      sec_inc_now = {model.active[cfg_index(A_SEC_INC_HI)][7:0], model.active[cfg_index(A_SEC_INC_LO)]};
      // the secondary takes a new SEC_INC at the next slot boundary, or a servo clamp change there
      if (sec_inc_now != model_sec_inc || model.active[cfg_index(A_SERVO_CLAMP)] != model_servo_clamp) begin
        model_sec_inc = sec_inc_now;
        model_servo_clamp = model.active[cfg_index(A_SERVO_CLAMP)];
        relax_until = cycle + SECONDARY_LOAD_CYCLES;
      end
      if (model.pri_inc() != model_increment) begin
        model_increment = model.pri_inc();
        increment_next = 96'(model_increment);
        increment_deadline = cycle + INC_WINDOW;
        interval.open = 1'b0;
      end
      if (model.pri_slew_step() != model_slew_step) begin
        model_slew_step = model.pri_slew_step();
        slew_step_next = model_slew_step;
        slew_step_deadline = cycle + SLEW_STEP_WINDOW;
        interval.open = 1'b0;
      end
      if (model.op_serial != op_serial) begin
        op_serial = model.op_serial;
        relax_until = cycle + OP_WINDOW + SECONDARY_OP_CYCLES;
        if (model.op_last_kind == OP_KIND_SLEW && model.pri_slew_step() != '0)
          relax_until += longint'((model.op_last_amount < 0 ? -model.op_last_amount : model.op_last_amount) *
                                  (longint'(1) << 32) / longint'(model.pri_slew_step()));
        if (model.op_last_kind == OP_KIND_STEP && model.op_last_amount != 0) begin
          step_pending = 1'b1;
          step_optional = 1'b0;
          step_amount = 96'(model.op_last_amount) << 32;
          step_deadline = cycle + OP_WINDOW;
          interval.open = 1'b0;
        end else if (model.op_last_kind == OP_KIND_SLEW && model.op_last_amount != 0) begin
          slew_state = SLEW_PENDING;
          slew_negative = model.op_last_amount < 0;
          slew_remaining = slew_negative ? -(96'(model.op_last_amount) << 32) : 96'(model.op_last_amount) << 32;
          slew_deadline = cycle + OP_WINDOW;
        end
      end
    endfunction

    // A jump of the primary that the testbench forces itself, within the given clk_sys cycles,
    // followed like a software step
    function void expect_jump(logic [95:0] amount, int cycles);
      step_pending = 1'b1;
      step_optional = 1'b0;
      step_amount = amount;
      step_deadline = cycle + cycles;
      interval.open = 1'b0;
    endfunction

    // Deadlines of the pending events. An operation accepted while clk_ref is stopped waits for it.
    function void expire();
      if (model.ref_stopped) begin
        if (step_pending) step_deadline++;
        if (slew_state == SLEW_PENDING) slew_deadline++;
      end
      // An anchor taken in the last cycle has judged no advance yet. After a clk_sys stall the
      // output can first be valid again only at the deadline of a change loaded at the restart.
      if (increment_deadline >= 0 && cycle > increment_deadline) begin
        if (anchored && anchor_cycle < cycle - 1)
          fail($sformatf("PRI_INC change to %h not seen at the output (anchored at cycle %0d, deadline %0d)",
                         increment_next, anchor_cycle, increment_deadline));
        increment = increment_next;
        increment_deadline = -1;
      end
      if (slew_step_deadline >= 0 && cycle > slew_step_deadline) begin
        slew_step = slew_step_next;
        slew_step_deadline = -1;
      end
      if (step_pending && cycle > step_deadline) begin
        if (anchored && !step_optional) fail($sformatf("step of %0d ns not seen at the output", step_amount[95:32]));
        step_pending = 1'b0;
      end
      if (slew_state == SLEW_PENDING && cycle > slew_deadline) begin
        if (anchored) fail("slew did not start at the output");
        slew_state = SLEW_NONE;
      end
      if (slew_state == SLEW_STOPPING && cycle > slew_stop_deadline) slew_state = SLEW_NONE;
    endfunction

    // One slew addend, at most the step, the exact remainder last
    function logic [95:0] slew_addend(logic [95:0] step);
      logic [95:0] magnitude;
      magnitude = (slew_remaining < step) ? slew_remaining : step;
      return slew_negative ? -magnitude : magnitude;
    endfunction

    // Does an output advance split into the increment, a step, a slew addend and a decay move
    function bit explain(logic [95:0] advance, bit decaying_before, bit decaying_now, output bit new_increment,
                         output bit with_step, output int slew_choice, output logic [95:0] decay_move);
      logic [95:0] increments[2];
      logic [95:0] steps[2];
      logic [95:0] slews[3];
      int          increment_count;
      int          step_count;
      int          slew_count;
      increments[0] = increment;
      increment_count = 1;
      if (increment_deadline >= 0) begin
        increments[1] = increment_next;
        increment_count = 2;
      end
      steps[0] = '0;
      steps[1] = step_amount;
      step_count = step_pending ? 2 : 1;
      slew_count = 1;
      slews[0] = '0;
      case (slew_state)
        SLEW_PENDING, SLEW_ENDING, SLEW_STOPPING: begin
          slews[1] = slew_addend(slew_step);
          slew_count = 2;
          if (slew_step_deadline >= 0) begin
            slews[2] = slew_addend(slew_step_next);
            slew_count = 3;
          end
        end
        SLEW_RUNNING: begin
          // a running slew adds in every cycle until its remainder is taken
          slews[0] = slew_addend(slew_step);
          if (slew_step_deadline >= 0) begin
            slews[1] = slew_addend(slew_step_next);
            slew_count = 2;
          end
        end
        default: ;
      endcase
      for (int i = 0; i < increment_count; i++)
        for (int s = 0; s < step_count; s++)
          for (int w = 0; w < slew_count; w++) begin
            logic [95:0] rest;
            rest = advance - increments[i] - steps[s] - slews[w];
            if (decay_allowed(rest, decaying_before, decaying_now)) begin
              new_increment = (i == 1);
              with_step = (s == 1);
              slew_choice = w;
              decay_move = rest;
              return 1'b1;
            end
          end
      return 1'b0;
    endfunction

    // The offset moves toward zero by the slew step per cycle or stays, and its last move is the
    // exact remainder, in the cycle whose output no longer shows decaying
    function bit decay_allowed(logic [95:0] move, bit decaying_before, bit decaying_now);
      logic [95:0] magnitude;
      int sign;
      if (move == '0) return 1'b1;
      if (!decaying_before) return 1'b0;
      sign = move[95] ? -1 : 1;
      if (decay_sign != 0 && sign != decay_sign) return 1'b0;
      magnitude = move[95] ? -move : move;
      if (decaying_now) return magnitude == slew_step || (slew_step_deadline >= 0 && magnitude == slew_step_next);
      return magnitude <= slew_step || (slew_step_deadline >= 0 && magnitude <= slew_step_next);
    endfunction

    // Called at every clk_sys rising edge outside the clk_sys reset with the outputs of the cycle
    function void sys_edge(logic [95:0] time_value, logic time_valid, logic [5:0] status, real crystal_ns,
                           bit crystal_running);
      bit on_primary;
      cycle++;
      sys_edge_time = $realtime;
      place_ticks();
      follow_model();
      expire();
      if (restart_countdown > 0) restart_countdown--;
      valid_cycles = time_valid ? valid_cycles + 1 : 0;
      if (episode.open && episode.restart_cycle >= 0) begin
        if (episode.drop_cycle < 0 && !time_valid) episode.drop_cycle = cycle;
        if (episode.drop_cycle >= 0 && time_valid && !previous_valid) begin
          episode.rises++;
          if (episode.rise_cycle < 0) episode.rise_cycle = cycle;
        end
      end
      on_primary = time_valid && !status[ON_SECONDARY] && !status[BOTH_BAD];
      guard_edge(time_value, time_valid, status);

      if (!on_primary || restart_countdown > 0 || !previous_valid || status[GUARD_HOLD]) begin
        anchored = 1'b0;
      end else if (!anchored) begin
        // the failback cycle itself is judged against the interpolator, the primary follows from here
        anchored = 1'b1;
        anchor_cycle = cycle;
        expected = time_value;
        decay_sign = 0;
        decay_sum = '0;
        // a slew that started while the output was elsewhere is followed loosely from here
        if (slew_state == SLEW_RUNNING) slew_state = SLEW_ENDING;
      end else begin
        logic [95:0] advance;
        bit          new_increment;
        bit          with_step;
        int          slew_choice;
        logic [95:0] decay_move;
        advance = time_value - previous_time;
        checks++;
        if (explain(advance, previous_status[DECAYING], status[DECAYING], new_increment, with_step, slew_choice,
                    decay_move)) begin
          expected = expected + advance;
          exact_cycles++;
          take_events(new_increment, with_step, slew_choice, decay_move, status[DECAYING]);
        end else begin
          fail($sformatf("tb_time advanced by %h, increment %h%s%s%s", advance, increment,
                         step_pending ? ", step pending" : "",
                         slew_state != SLEW_NONE ? $sformatf(", slew %0d remaining %h", slew_state, slew_remaining) : "",
                         previous_status[DECAYING] ? ", decaying" : ""));
          expected = time_value;
        end
        if (expected != time_value) fail($sformatf("tb_time %h, model %h", time_value, expected));
      end

      secondary_edge(time_value, time_valid, status);
      failover_edge(status);
      freeze_edge(time_value, time_valid, status);
      // the interpolator held at its clamp, shown by an advance below PRI_INC and any decay move
      if (time_valid && previous_valid && status[ON_SECONDARY] && previous_status[ON_SECONDARY] &&
          time_value - previous_time + (status[DECAYING] ? slew_step : '0) < increment)
        cg_time_model.sample(status[DECAYING] ? EV_CLAMPED_DECAYING : EV_CLAMPED);
      rate_edge(time_value, time_valid, status, crystal_ns, crystal_running);
      previous_time = time_value;
      previous_valid = time_valid;
      previous_status = status;
    endfunction

    // The output on the secondary against the interpolator and the offset decay
    function void secondary_edge(logic [95:0] time_value, logic time_valid, logic [5:0] status);
      bit on_secondary;
      bit relaxed;
      logic [95:0] sec_inc;
      logic [31:0] servo_clamp;
      on_secondary = time_valid && status[ON_SECONDARY] && !status[BOTH_BAD] && restart_countdown == 0;
      if (relax_countdown > 0) relax_countdown--;
      sec_inc = 96'({model.active[cfg_index(A_SEC_INC_HI)][7:0], model.active[cfg_index(A_SEC_INC_LO)]});
      servo_clamp = model.active[cfg_index(A_SERVO_CLAMP)];
      if (servo_clamp > 32'h7FFF_FFFF) servo_clamp = 32'h7FFF_FFFF;
      relaxed = relax_countdown > 0 || cycle < relax_until || increment_deadline >= 0 || slew_step_deadline >= 0;
      // A guard hold on the secondary, the switch cycle included, keeps the output above its source,
      // so guard_edge judges it and the interpolator is followed afresh once the hold ends.
      if (time_valid && status[ON_SECONDARY] && status[GUARD_HOLD]) begin
        interp.stop();
        previous_on_secondary = 1'b0;
        return;
      end
      if (!on_secondary) begin
        // failback: the switch cycle advances by the interpolator's own advance
        if (interp.active && previous_on_secondary && previous_valid && time_valid && !status[BOTH_BAD] &&
            restart_countdown == 0) begin
          checks++;
          failbacks_judged++;
          if (!interp.failback_edge(time_value, cycle, increment, increment_deadline >= 0 ? increment_next : increment,
                                    slew_step, slew_step_deadline >= 0 ? slew_step_next : slew_step, relaxed,
                                    sec_inc - 96'(servo_clamp), sec_inc + 96'(servo_clamp)))
            fail($sformatf("output advanced by %h in the failback cycle, which no reading of the interpolator gives",
                           time_value - previous_time));
        end
        interp.stop();
      end else if (!previous_on_secondary || !previous_valid || !interp.active) begin
        // a switch starts the offset with a pause, any other start sees it in an unknown phase
        if (previous_valid && !previous_status[ON_SECONDARY]) begin
          bit          new_increment;
          bit          with_step;
          int          slew_choice;
          logic [95:0] decay_move;
          // the switch cycle advances by the primary's own advance, with no decay move
          checks++;
          interp.switches_judged++;
          if (!explain(time_value - previous_time, 1'b0, 1'b0, new_increment, with_step, slew_choice, decay_move))
            fail($sformatf("output advanced by %h in the switch cycle, PRI_INC %h", time_value - previous_time,
                           increment));
          interp.anchor(time_value, cycle, increment, interp.pause_cycles);
        end else begin
          interp.anchor(time_value, cycle, increment, 0);
          relax_countdown = ANCHOR_RELAX_CYCLES;
        end
      end else begin
        checks++;
        if (!interp.cycle_edge(time_value, cycle, previous_status[DECAYING], status[DECAYING], increment,
                               increment_deadline >= 0 ? increment_next : increment, slew_step,
                               slew_step_deadline >= 0 ? slew_step_next : slew_step, relaxed,
                               sec_inc - 96'(servo_clamp), sec_inc + 96'(servo_clamp))) begin
          fail(interp.last_error);
          interp.anchor(time_value, cycle, increment, 0);
          relax_countdown = ANCHOR_RELAX_CYCLES;
        end else begin
          if (interp.clamp_held) cg_time_model.sample(EV_INTERP_CLAMP_HELD);
          if (interp.correction_seen) cg_time_model.sample(EV_HOLD_CORRECTION);
          if (interp.all_exact() && previous_status[DECAYING]) cg_time_model.sample(EV_INTERP_DECAY);
          if (interp.all_exact() && !relaxed) trim_edge(sec_inc);
        end
      end
      previous_on_secondary = on_secondary;
    endfunction

    // The trim of the secondary as the interpolator shows it, when every reading agrees on it
    function void trim_edge(logic [95:0] sec_inc);
      logic [95:0] distance;
      distance = interp.hypotheses[0].distance;
      foreach (interp.hypotheses[i]) if (interp.hypotheses[i].distance != distance) return;
      trims_seen++;
      secondary_trim = $signed(distance - sec_inc);
    endfunction

    function void take_events(bit new_increment, bit with_step, int slew_choice, logic [95:0] decay_move,
                              bit decaying_now);
      bit slew_added;
      slew_added = 1'b0;
      if (new_increment) begin
        increment = increment_next;
        increment_deadline = -1;
        increment_changes++;
        cg_time_model.sample(EV_INCREMENT_CHANGE);
      end
      if (with_step) begin
        step_pending = 1'b0;
        steps_seen++;
        cg_time_model.sample(decay_sign != 0 || decay_move != '0 ? EV_STEP_IN_DECAY : EV_STEP);
        interval.open = 1'b0;
      end
      if (slew_state != SLEW_NONE) begin
        logic [95:0] addend;
        logic [95:0] magnitude;
        bit taken;
        case (slew_state)
          SLEW_RUNNING: begin
            taken = 1'b1;
            addend = (slew_choice == 1) ? slew_addend(slew_step_next) : slew_addend(slew_step);
          end
          default: begin
            taken = slew_choice != 0;
            addend = (slew_choice == 2) ? slew_addend(slew_step_next) : slew_addend(slew_step);
          end
        endcase
        if (taken) begin
          slew_added = 1'b1;
          magnitude = slew_negative ? -addend : addend;
          slew_remaining = slew_remaining - magnitude;
          if (slew_state == SLEW_STOPPING) slew_stop_seen = 1'b1;
          else slew_state = SLEW_RUNNING;
          interval.slewing = 1'b1;
          if (slew_remaining == '0) begin
            slew_state = SLEW_NONE;
            slews_done++;
            cg_time_model.sample(decaying_now ? EV_SLEW_IN_DECAY : EV_SLEW_DONE);
          end
        end else if (slew_state == SLEW_ENDING || (slew_state == SLEW_STOPPING && slew_stop_seen)) begin
          slew_state = SLEW_NONE;
        end
      end
      if (decay_move != '0) begin
        decay_sign = decay_move[95] ? -1 : 1;
        decay_sum = decay_sum + decay_move;
        interval.slewing = 1'b1;
        if (slew_added) interval.slew_in_decay = 1'b1;
      end
      if (!decaying_now && decay_sign != 0) begin
        last_offset_ns = time_to_ns(decay_sum[95] ? -decay_sum : decay_sum);
        if (last_offset_ns > max_offset_ns) max_offset_ns = last_offset_ns;
        decays_done++;
        cg_time_model.sample(EV_DECAY_DONE);
        decay_sign = 0;
        decay_sum = '0;
      end
    endfunction

    // Legal moves of the controller, and a lockout that ends after FO_CTRL.lockout observed slot ticks
    function void failover_edge(logic [5:0] status);
      fo_state_e next;
      bit legal;
      next = fo_state_of(status);
      if (next == FO_ILLEGAL) begin
        fail($sformatf("tb_status %b is no controller state", status));
        return;
      end
      if (next == fo_state) return;
      case (fo_state)
        FO_PRIMARY: legal = next == FO_HOLDOVER;
        FO_HOLDOVER: legal = next == FO_LOCKOUT || next == FO_READY || (next == FO_PRIMARY && vote_distrust_possible);
        FO_LOCKOUT: legal = next == FO_READY || next == FO_HOLDOVER || (next == FO_PRIMARY && vote_distrust_possible);
        FO_READY: legal = next == FO_PRIMARY || next == FO_HOLDOVER;
        default: legal = 1'b0;
      endcase
      checks++;
      if (!legal) begin
        fail($sformatf("controller moved from %s to %s", fo_state.name(), next.name()));
      end else begin
        int move;
        move = transition_of(fo_state, next);
        if (move >= 0) begin
          transitions[move]++;
          cg_time_model.sample(time_event_e'(int'(EV_PRIMARY_TO_HOLDOVER) + move));
        end
      end
      if (next == FO_LOCKOUT) begin
        lockout_start_tick = model.tick;
        lockout_slots = int'(model.active[cfg_index(A_FO_CTRL)][15:0]);
      end
      if (fo_state == FO_LOCKOUT && next == FO_READY && lockout_start_tick >= 0 && !model.ref_in_reset &&
          !model.ref_lost) begin
        longint first_slot_tick;
        longint last_slot_tick;
        // the n-th slot boundary after the start, observed within a tick of its edge
        first_slot_tick = (lockout_start_tick / SLOT_TICKS + longint'(lockout_slots)) * SLOT_TICKS;
        last_slot_tick = first_slot_tick + 1;
        checks++;
        lockouts_timed++;
        cg_time_model.sample(EV_LOCKOUT_TIMED);
        if (model.tick < first_slot_tick || model.tick > last_slot_tick + 1)
          fail($sformatf("lockout of %0d slots from tick %0d ended at tick %0d, expected at %0d", lockout_slots,
                         lockout_start_tick, model.tick, first_slot_tick));
      end
      // The move comes a fixed number of cycles after the clk_ref edge of the tick that causes it:
      // the end of the lockout at an observed slot tick, the end of the settle state after the
      // re-phase tick. The re-phase takes the first observed tick once the requests allow it,
      // which after a manual switch need not follow a slot tick.
      if (legal && (next == FO_LOCKOUT || next == FO_READY) && !model.ref_in_reset && !model.ref_lost) begin
        longint first;
        longint last;
        bit     found;
        found = 1'b0;
        foreach (interp.edges[i]) begin
          first = interp.edges[i].cycle + interp.load_first + (fo_state == FO_HOLDOVER ? SETTLE_CYCLES : 0);
          last = first + interp.load_last - interp.load_first;
          if (fo_state == FO_LOCKOUT && interp.edges[i].tick % SLOT_TICKS != 0) continue;
          if (cycle >= first && cycle <= last) found = 1'b1;
        end
        if (fo_state == FO_HOLDOVER || fo_state == FO_LOCKOUT) begin
          checks++;
          moves_timed++;
          if (!found)
            fail($sformatf("controller left %s in a cycle that follows no %s tick by the expected distance",
                           fo_state.name(), fo_state == FO_LOCKOUT ? "slot" : "re-phase"));
        end
      end
      if (next != FO_LOCKOUT) lockout_start_tick = -1;
      fo_state = next;
    endfunction

    // A held output keeps its value. On the primary without an offset, the first output after the
    // hold is the first source value that is not below it, so it lies less than PRI_INC above.
    function void guard_edge(logic [95:0] time_value, logic time_valid, logic [5:0] status);
      if (status[GUARD_HOLD]) begin
        guard_cycles++;
        checks++;
        if (time_value != previous_time)
          fail($sformatf("output moved by %.3f ns while the monotonic guard held it",
                         time_to_ns(time_value - previous_time)));
      end else if (previous_status[GUARD_HOLD] && time_valid && !status[ON_SECONDARY] &&
                   !status[DECAYING] && !previous_status[DECAYING]) begin
        checks++;
        if (time_value - previous_time >= increment)
          fail($sformatf("output advanced by %.3f ns at the end of a guard hold, PRI_INC %.3f ns",
                         time_to_ns(time_value - previous_time), time_to_ns(increment)));
      end
    endfunction

    // With both_bad set tb_valid is low. The output freezes at the clamp only where its source
    // stopped, that is on the secondary with clk_ref away. A distrusted secondary that meets a
    // failover request or a blamed primary leaves the output running on its source.
    function void freeze_edge(logic [95:0] time_value, logic time_valid, logic [5:0] status);
      if (!status[BOTH_BAD]) begin
        frozen = 1'b0;
        still_cycles = 0;
        return;
      end
      checks++;
      if (time_valid) fail("tb_valid high with both sources distrusted");

      // source running
      if (!status[ON_SECONDARY] || ref_back) begin
        frozen = 1'b0;
        running_distrusts++;
        if (time_value != previous_time || status[GUARD_HOLD] || restart_countdown > 0) begin
          still_cycles = 0;
          return;
        end
        still_cycles++;
        checks++;
        if (still_cycles > FREEZE_CYCLES)
          fail($sformatf("output held for %0d cycles with both_bad set while its source runs (%s)", still_cycles,
                         status[ON_SECONDARY] ? "secondary" : "primary"));
        return;
      end
      still_cycles = 0;
      if (!ref_away) begin
        frozen = 1'b0;
        return;
      end

      // clk_ref away on the secondary
      if (!frozen) begin
        frozen = 1'b1;
        frozen_cycles = 0;
        freezes++;
        cg_time_model.sample(EV_FROZEN);
      end else begin
        frozen_cycles++;
        if (frozen_cycles > FREEZE_CYCLES) begin
          checks++;
          if (time_value != previous_time)
            fail($sformatf("output moved by %.3f ns %0d cycles into a clk_ref outage on the secondary",
                           time_to_ns(time_value - previous_time), frozen_cycles));
        end
      end
    endfunction

    // Rate against the crystal over intervals of at least one slot
    function void rate_edge(logic [95:0] time_value, logic time_valid, logic [5:0] status, real crystal_ns,
                            bit crystal_running);
      bit usable;
      usable = valid_cycles > VALID_SETTLE_CYCLES && !status[BOTH_BAD] && crystal_running &&
          restart_countdown == 0 && previous_valid &&
          status[ON_SECONDARY] == previous_status[ON_SECONDARY] && !step_pending;
      if (!usable) begin
        interval.open = 1'b0;
        return;
      end
      if (!interval.open) begin
        start_interval(time_value, status, crystal_ns);
        return;
      end
      interval.increment_sum_ns += time_to_ns(increment);
      if (status[GUARD_HOLD]) begin
        interval.held = 1'b1;
        interval.held_value = time_value;
      end
      if (status[DECAYING] || slew_state != SLEW_NONE) interval.slewing = 1'b1;
      if (status[DECAYING] && slew_state != SLEW_NONE) interval.slew_in_decay = 1'b1;
      if (crystal_ns - interval.crystal_ns >= slot_ns) begin
        judge_interval(time_value, crystal_ns);
        start_interval(time_value, status, crystal_ns);
      end
    endfunction

    function void start_interval(logic [95:0] time_value, logic [5:0] status, real crystal_ns);
      interval.open = 1'b1;
      interval.time_value = time_value;
      interval.crystal_ns = crystal_ns;
      interval.increment_sum_ns = 0.0;
      interval.on_secondary = status[ON_SECONDARY];
      interval.slewing = status[DECAYING] || slew_state != SLEW_NONE;
      interval.slew_in_decay = status[DECAYING] && slew_state != SLEW_NONE;
      interval.held = status[GUARD_HOLD];
      interval.held_value = time_value;
    endfunction

    // Advance against t * (1 + f), within r * t plus two increments of the source. A slew in the
    // direction of an offset decay adds its step to every decay move, so an interval in which the
    // two overlap gets 2r. A held output stands still above its source, so an interval with a guard
    // hold keeps the upper limit and is bounded below only by the value held.
    function void judge_interval(logic [95:0] time_value, real crystal_ns);
      real t;
      real advance_ns;
      real low_ns;
      real high_ns;
      real slack_ns;
      real rate;
      real error_ns;
      t = crystal_ns - interval.crystal_ns;
      advance_ns = time_to_ns(time_value - interval.time_value);
      rate = interval.slewing ? real'(model.active[cfg_index(A_SLEW_RATE)][10:0]) / 1048576.0 : 0.0;
      if (interval.slew_in_decay) begin
        rate = 2.0 * rate;
        slew_in_decay_checks++;
      end
      if (interval.on_secondary) begin
        real sec_inc_ns;
        real clamp_ns;
        logic [31:0] clamp;
        clamp = model.active[cfg_index(A_SERVO_CLAMP)];
        if (clamp > 32'h7FFF_FFFF) clamp = 32'h7FFF_FFFF;
        sec_inc_ns = time_to_ns(96'({model.active[cfg_index(A_SEC_INC_HI)][7:0], model.active[cfg_index(A_SEC_INC_LO)]}));
        clamp_ns = time_to_ns(96'(clamp));
        slack_ns = rate * t + 2.0 * (sec_inc_ns + clamp_ns);
        low_ns = t * (sec_inc_ns - clamp_ns) / REF_PERIOD_NS - slack_ns;
        high_ns = t * (sec_inc_ns + clamp_ns) / REF_PERIOD_NS + slack_ns;
      end else begin
        slack_ns = rate * t + 2.0 * time_to_ns(increment);
        low_ns = interval.increment_sum_ns - slack_ns;
        high_ns = interval.increment_sum_ns + slack_ns;
      end
      if (interval.held) begin
        low_ns = time_to_ns(interval.held_value - interval.time_value);
        held_checks++;
      end
      rate_checks++;
      checks++;
      if (interval.on_secondary) cg_time_model.sample(interval.slewing ? EV_RATE_SECONDARY_SLEWING : EV_RATE_SECONDARY);
      else cg_time_model.sample(interval.slewing ? EV_RATE_PRIMARY_SLEWING : EV_RATE_PRIMARY);
      error_ns = (advance_ns < low_ns) ? low_ns - advance_ns : (advance_ns > high_ns ? advance_ns - high_ns : 0.0);
      if (error_ns > max_rate_error_ns) max_rate_error_ns = error_ns;
      if (trace)
        $display("time model: %0t interval on the %s, %.3f ns over %.3f ns, bound %.3f to %.3f, slewing %0d, slew in decay %0d, held %0d",
                 $realtime, interval.on_secondary ? "secondary" : "primary", advance_ns, t, low_ns, high_ns,
                 interval.slewing, interval.slew_in_decay, interval.held);
      if (error_ns > 0.0)
        fail($sformatf("output advanced %.3f ns over %.3f ns of crystal time on the %s, bound %.3f to %.3f ns",
                       advance_ns, t, interval.on_secondary ? "secondary" : "primary", low_ns, high_ns));
    endfunction

    // Phase of the output against the crystal before a clk_sys stall, sampled at a clk_sys edge
    function void episode_begin(logic [95:0] time_value, real crystal_ns);
      episode.open = 1'b1;
      episode.phase_ns = time_to_ns(time_value) - crystal_ns;
      episode.restart_cycle = -1;
      episode.drop_cycle = -1;
      episode.seed_cycle = -1;
      episode.rise_cycle = -1;
      episode.rises = 0;
    endfunction

    // After a stall that ends in a clk_ref reset the output keeps its phase within two increments of
    // its source. Otherwise tb_valid shows the old output for at most three cycles after the
    // restart, then stays low until the primary load from the reseeded secondary, which cannot
    // come before the first snapshot after the reset, and rises once. Returns the lag of the
    // output, positive when it fell behind the crystal.
    function real episode_end(logic [95:0] time_value, logic [5:0] status, real crystal_ns, string what);
      real lag_ns;
      real bound_ns;
      longint stale;
      episode.open = 1'b0;
      lag_ns = episode.phase_ns - (time_to_ns(time_value) - crystal_ns);
      if (status[ON_SECONDARY]) begin
        logic [31:0] clamp;
        clamp = model.active[cfg_index(A_SERVO_CLAMP)];
        if (clamp > 32'h7FFF_FFFF) clamp = 32'h7FFF_FFFF;
        bound_ns = 2.0 * time_to_ns(96'({model.active[cfg_index(A_SEC_INC_HI)][7:0],
                                          model.active[cfg_index(A_SEC_INC_LO)]}) + 96'(clamp));
      end else begin
        bound_ns = 2.0 * time_to_ns(increment);
      end
      stale = (episode.drop_cycle < 0) ? -1 : episode.drop_cycle - episode.restart_cycle;
      checks++;
      episodes_judged++;
      if ((lag_ns < 0.0 ? -lag_ns : lag_ns) > max_episode_lag_ns) max_episode_lag_ns = lag_ns < 0.0 ? -lag_ns : lag_ns;
      $display("time model: %s, output lag %.3f ns (bound %.3f ns), tb_valid %s", what, lag_ns, bound_ns,
               episode.restart_cycle < 0 ? "high, no restart seen" : stale < 0 ? "high throughout" :
               $sformatf("low from restart cycle %0d, back %0d cycles after the first snapshot", stale + 1,
                         episode.rise_cycle - episode.seed_cycle));
      if (episode.restart_cycle < 0) begin
        fail($sformatf("%s: no clk_sys restart seen", what));
      end else if ((lag_ns < 0.0 ? -lag_ns : lag_ns) > bound_ns) begin
        if (stale < 0 || stale > 3)
          fail($sformatf("%s: output off the crystal by %.3f ns with tb_valid high %s", what, lag_ns,
                         stale < 0 ? "throughout" : $sformatf("for %0d cycles after the restart", stale)));
        else if (episode.rises != 1 || episode.seed_cycle < 0 || episode.rise_cycle <= episode.seed_cycle)
          fail($sformatf("%s: tb_valid rose %0d times after the restart, first %0d cycles after the first snapshot",
                         what, episode.rises, episode.rise_cycle - episode.seed_cycle));
      end
      return lag_ns;
    endfunction

    function void report();
      $display("time model: %0d exact cycles on the primary, %0d steps, %0d slews, %0d decays (largest offset %.3f ns), %0d PRI_INC changes, %0d rate intervals (%0d with a slew in a decay, %0d with a guard hold), %0d lockouts timed, %0d freezes, %0d cycles with both_bad and a running source",
               exact_cycles, steps_seen, slews_done, decays_done, max_offset_ns, increment_changes, rate_checks,
               slew_in_decay_checks, held_checks, lockouts_timed, freezes, running_distrusts);
      $display("time model: %0d cycles on the secondary exact (%0d clamped, %0d decaying), %0d loads at a held clamp, %0d holdover corrections, %0d anchors, %0d mismatches",
               interp.exact_cycles, interp.clamped_cycles, interp.decay_cycles, interp.clamp_loads, interp.corrections,
               interp.anchors, interp.mismatches);
      $display("time model: %0d switches to the secondary and %0d failbacks judged against the old source's advance",
               interp.switches_judged, failbacks_judged);
      if (guard_cycles > 0) $display("time model: %0d cycles held by the monotonic guard", guard_cycles);
      if (episodes_judged > 0)
        $display("time model: %0d clk_sys stalls judged against the crystal, largest lag %.3f ns", episodes_judged,
                 max_episode_lag_ns);
      $display("time model: %0d controller moves timed to the cycle, trim known in %0d cycles (last %0d), %0d readings dropped for a trim beyond the clamp",
               moves_timed, trims_seen, secondary_trim, interp.out_of_clamp);
    endfunction
  endclass

endpackage

// Output time model and its scoreboard, compared with tb_time in every clk_sys cycle
package wtb_model_time_pkg;
  timeunit 1ns; timeprecision 1ps;

  import wtb_model_pkg::*;

  localparam int ON_SECONDARY = 0;
  localparam int BOTH_BAD = 1;
  localparam int DECAYING = 3;
  localparam int LOCKOUT = 4;
  localparam int HOLDOVER = 5;

  // Windows in clk_sys cycles for events the model knows only to within a few ticks. A tick is
  // observed 2 to 3 cycles after its edge and the output pipeline adds 9, and an operation is
  // applied 2 ticks after clk_ref sees the request.
  localparam int INC_WINDOW = 40;
  localparam int SLEW_STEP_WINDOW = 70;
  localparam int OP_WINDOW = 96;
  localparam int RESTART_CYCLES = 16;
  // a rate interval starts one tick after tb_valid rises, past the first interpolator load
  localparam int VALID_SETTLE_CYCLES = 16;

  typedef enum int {
    SLEW_NONE,
    SLEW_PENDING,
    SLEW_RUNNING,
    SLEW_ENDING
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
    EV_CLAMPED_DECAYING
  } time_event_e;

  // A sample at the start of a rate interval
  typedef struct {
    bit          open;
    logic [95:0] time_value;
    real         crystal_ns;
    real         increment_sum_ns;
    bit          slewing;
    bit          on_secondary;
    longint      cycles;
  } interval_t;

  // Failover controller states as tb_status shows them
  typedef enum int {
    FO_PRIMARY,
    FO_HOLDOVER,
    FO_LOCKOUT,
    FO_READY,
    FO_ILLEGAL
  } fo_state_e;

  function automatic fo_state_e fo_state_of(logic [5:0] status);
    if (!status[ON_SECONDARY]) return (status[LOCKOUT] || status[HOLDOVER]) ? FO_ILLEGAL : FO_PRIMARY;
    if (status[LOCKOUT] && status[HOLDOVER]) return FO_ILLEGAL;
    if (status[HOLDOVER]) return FO_HOLDOVER;
    if (status[LOCKOUT]) return FO_LOCKOUT;
    return FO_READY;
  endfunction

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
    logic [39:0] model_increment;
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

    // step waiting for its apply tick
    bit          step_pending;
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
    bit     increment_change_seen;

    // failover states and the lockout length in observed slot ticks
    fo_state_e fo_state;
    longint    lockout_start_tick;
    int        lockout_slots;
    int        lockouts_timed;
    int        illegal_moves;

    // rate against the crystal
    interval_t interval;
    real       slot_ns;
    int        rate_checks;
    real       max_rate_error_ns;
    real       max_rate_margin_ppm;

    bit        trace;

    covergroup cg_time_model with function sample (time_event_e kind);
      cp_kind : coverpoint kind;
    endgroup

    function new(wtb_model handle);
      cg_time_model = new();
      model = handle;
      trace = $test$plusargs("time_trace");
      checks = 0;
      errors = 0;
      reported = 0;
      cycle = 0;
      exact_cycles = 0;
      steps_seen = 0;
      slews_done = 0;
      decays_done = 0;
      max_offset_ns = 0.0;
      last_offset_ns = 0.0;
      rate_checks = 0;
      max_rate_error_ns = 0.0;
      max_rate_margin_ppm = 1.0e9;
      lockouts_timed = 0;
      illegal_moves = 0;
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
      increment = 96'(model_increment);
      increment_deadline = -1;
      model_slew_step = model.pri_slew_step();
      slew_step = model_slew_step;
      slew_step_deadline = -1;
      slew_state = SLEW_NONE;
      step_pending = 1'b0;
      decay_sign = 0;
      decay_sum = '0;
      restart_countdown = 0;
      valid_cycles = 0;
      interval.open = 1'b0;
      fo_state = FO_PRIMARY;
      lockout_start_tick = -1;
    endfunction

    // clk_sys sees clk_ref in reset: the primary ends its slew and a slew not yet started is dropped
    function void ref_reset();
      if (slew_state == SLEW_PENDING) slew_state = SLEW_NONE;
      if (slew_state == SLEW_RUNNING) slew_state = SLEW_ENDING;
      step_pending = 1'b0;
      // the tick count restarts, so a running lockout is not timed
      lockout_start_tick = -1;
    endfunction

    // clk_sys stopped and restarted: the output may hold its stale value for a while
    function void sys_restart();
      restart_countdown = RESTART_CYCLES;
      anchored = 1'b0;
      interval.open = 1'b0;
    endfunction

    // Configuration and operations from the model
    function void follow_model();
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
        if (model.op_last_kind == OP_KIND_STEP) begin
          step_pending = 1'b1;
          step_amount = 96'(model.op_last_amount) << 32;
          step_deadline = cycle + OP_WINDOW;
          interval.open = 1'b0;
        end else if (model.op_last_amount != 0) begin
          slew_state = SLEW_PENDING;
          slew_negative = model.op_last_amount < 0;
          slew_remaining = slew_negative ? -(96'(model.op_last_amount) << 32) : 96'(model.op_last_amount) << 32;
          slew_deadline = cycle + OP_WINDOW;
        end
      end
    endfunction

    // Deadlines of the pending events
    function void expire();
      if (increment_deadline >= 0 && cycle > increment_deadline) begin
        if (anchored) fail($sformatf("PRI_INC change to %h not seen at the output", increment_next));
        increment = increment_next;
        increment_deadline = -1;
      end
      if (slew_step_deadline >= 0 && cycle > slew_step_deadline) begin
        slew_step = slew_step_next;
        slew_step_deadline = -1;
      end
      if (step_pending && cycle > step_deadline) begin
        if (anchored) fail($sformatf("step of %0d ns not seen at the output", step_amount[95:32]));
        step_pending = 1'b0;
      end
      if (slew_state == SLEW_PENDING && cycle > slew_deadline) begin
        if (anchored) fail("slew did not start at the output");
        slew_state = SLEW_NONE;
      end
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
        SLEW_PENDING, SLEW_ENDING: begin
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
      follow_model();
      expire();
      if (restart_countdown > 0) restart_countdown--;
      valid_cycles = time_valid ? valid_cycles + 1 : 0;
      on_primary = time_valid && !status[ON_SECONDARY] && !status[BOTH_BAD];

      if (!on_primary || restart_countdown > 0 || !previous_valid) begin
        anchored = 1'b0;
      end else if (!anchored) begin
        anchored = 1'b1;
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

      failover_edge(status);
      // the interpolator held at its clamp, shown by an advance below PRI_INC and any decay move
      if (time_valid && previous_valid && status[ON_SECONDARY] && previous_status[ON_SECONDARY] &&
          time_value - previous_time + (status[DECAYING] ? slew_step : '0) < increment)
        cg_time_model.sample(status[DECAYING] ? EV_CLAMPED_DECAYING : EV_CLAMPED);
      rate_edge(time_value, time_valid, status, crystal_ns, crystal_running);
      previous_time = time_value;
      previous_valid = time_valid;
      previous_status = status;
    endfunction

    function void take_events(bit new_increment, bit with_step, int slew_choice, logic [95:0] decay_move,
                              bit decaying_now);
      if (new_increment) begin
        increment = increment_next;
        increment_deadline = -1;
        increment_change_seen = 1'b1;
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
          magnitude = slew_negative ? -addend : addend;
          slew_remaining = slew_remaining - magnitude;
          slew_state = SLEW_RUNNING;
          interval.slewing = 1'b1;
          if (slew_remaining == '0) begin
            slew_state = SLEW_NONE;
            slews_done++;
            cg_time_model.sample(decaying_now ? EV_SLEW_IN_DECAY : EV_SLEW_DONE);
          end
        end else if (slew_state == SLEW_ENDING) begin
          slew_state = SLEW_NONE;
        end
      end
      if (decay_move != '0) begin
        decay_sign = decay_move[95] ? -1 : 1;
        decay_sum = decay_sum + decay_move;
        interval.slewing = 1'b1;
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
        illegal_moves++;
        fail($sformatf("tb_status %b is no controller state", status));
        return;
      end
      if (next == fo_state) return;
      case (fo_state)
        FO_PRIMARY: legal = next == FO_HOLDOVER;
        FO_HOLDOVER: legal = next == FO_LOCKOUT || next == FO_READY;
        FO_LOCKOUT: legal = next == FO_READY || next == FO_HOLDOVER;
        FO_READY: legal = next == FO_PRIMARY || next == FO_HOLDOVER;
        default: legal = 1'b0;
      endcase
      checks++;
      if (!legal) begin
        illegal_moves++;
        fail($sformatf("controller moved from %s to %s", fo_state.name(), next.name()));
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
      if (next != FO_LOCKOUT) lockout_start_tick = -1;
      fo_state = next;
    endfunction

    // Rate against the crystal over intervals of at least one slot
    function void rate_edge(logic [95:0] time_value, logic time_valid, logic [5:0] status, real crystal_ns,
                            bit crystal_running);
      bit usable;
      usable = valid_cycles > VALID_SETTLE_CYCLES && !status[BOTH_BAD] && crystal_running && restart_countdown == 0 && previous_valid &&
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
      interval.cycles++;
      if (status[DECAYING] || slew_state != SLEW_NONE) interval.slewing = 1'b1;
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
      interval.cycles = 0;
      interval.on_secondary = status[ON_SECONDARY];
      interval.slewing = status[DECAYING] || slew_state != SLEW_NONE;
    endfunction

    // Advance against t * (1 + f), within r * t plus two increments of the source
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
      rate_checks++;
      checks++;
      if (interval.on_secondary) cg_time_model.sample(interval.slewing ? EV_RATE_SECONDARY_SLEWING : EV_RATE_SECONDARY);
      else cg_time_model.sample(interval.slewing ? EV_RATE_PRIMARY_SLEWING : EV_RATE_PRIMARY);
      error_ns = (advance_ns < low_ns) ? low_ns - advance_ns : (advance_ns > high_ns ? advance_ns - high_ns : 0.0);
      if ((high_ns - advance_ns) / t * 1.0e6 < max_rate_margin_ppm) max_rate_margin_ppm = (high_ns - advance_ns) / t * 1.0e6;
      if ((advance_ns - low_ns) / t * 1.0e6 < max_rate_margin_ppm) max_rate_margin_ppm = (advance_ns - low_ns) / t * 1.0e6;
      if (error_ns > max_rate_error_ns) max_rate_error_ns = error_ns;
      if (trace)
        $display("time model: %0t interval on the %s, %.3f ns over %.3f ns, bound %.3f to %.3f, slewing %0d",
                 $realtime, interval.on_secondary ? "secondary" : "primary", advance_ns, t, low_ns, high_ns,
                 interval.slewing);
      if (error_ns > 0.0)
        fail($sformatf("output advanced %.3f ns over %.3f ns of crystal time on the %s, bound %.3f to %.3f ns",
                       advance_ns, t, interval.on_secondary ? "secondary" : "primary", low_ns, high_ns));
    endfunction

    function void report();
      $display("time model: %0d exact cycles on the primary, %0d steps, %0d slews, %0d decays (largest offset %.3f ns), %0d rate intervals, %0d lockouts timed",
               exact_cycles, steps_seen, slews_done, decays_done, max_offset_ns, rate_checks, lockouts_timed);
    endfunction
  endclass

endpackage

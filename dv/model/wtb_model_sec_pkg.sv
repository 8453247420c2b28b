// Absolute secondary time of every tick, against the ports that show it
package wtb_model_sec_pkg;
  timeunit 1ns; timeprecision 1ps;

  import wtb_model_pkg::*;
  import wtb_model_time_pkg::*;

  // A step or base correction, added to the secondary from tick on
  typedef struct {
    longint      tick;
    logic [95:0] amount;
  } sec_correction_t;

  // One reading of the seed: the secondary holds value at tick. A step whose apply tick is known
  // only to a few ticks gets one reading per tick, so each reading keeps its own steps.
  typedef struct {
    longint          tick;
    logic [95:0]     value;
    string           origin;
    sec_correction_t steps[$];
  } sec_reading_t;

  typedef sec_reading_t sec_reading_q[$];

  // A step known to apply at a tick from first to last
  typedef struct {
    longint      first;
    longint      last;
    logic [95:0] amount;
  } sec_step_t;

  typedef struct {
    longint tick;
    longint trim;
  } trim_change_t;

  // Output of the cycles in which a tick's first interpolated value can show
  typedef struct {
    longint      tick;
    logic [95:0] early;
    logic [95:0] late;
  } output_sample_t;

  // The secondary is followed as a seed plus ticks times SEC_INC plus the trim of every tick and
  // any step or base correction. The seed is known only to within a few ticks or one
  // interpolator step, so every seed the specification allows is kept as a reading, and each
  // value seen at the ports must fit at least one of them. The readings that do not fit are
  // dropped.
  class wtb_sec_model;
    wtb_model model;

    int          checks;
    int          errors;
    int          reported;
    logic [39:0] sec_inc;
    sec_reading_t readings[$];
    trim_change_t trims[$];
    sec_correction_t corrections[$];
    // steps since the clk_ref reset, for a seed that has no reading to start from
    sec_step_t   known_steps[$];
    int          op_serial;
    // the trim schedule is final up to this tick
    longint      settled_until;

    // output and primary, one entry per clk_sys cycle of the time scoreboard
    localparam int RING = 512;
    // the primary of a tick's observation cycle shows 12 or 13 cycles after its clk_ref edge, and
    // the tick's first interpolated value one cycle later
    localparam int PRIMARY_FIRST = 12;
    localparam int OUTPUT_FIRST = 13;
    // slot positions whose bundle may carry a holdover correction, where the quick check holds
    // the load value
    localparam int CORRECTION_FIRST = 43;
    localparam int CORRECTION_LAST = 44;
    localparam longint KEEP_TICKS = 8 * SLOT_TICKS;
    // fewest clk_sys cycles between two loaded ticks
    localparam int MIN_STEPS = 5;
    // The first tick observed after a clk_sys restart is a skipped tick, and clk_ref sees the
    // activity 2 to 3 of its cycles after the restart, so the primary load of the sys_reload
    // episode is done by about the fifth tick after the restart
    localparam int STALE_SURE_TICKS = 1;
    localparam int STALE_LAST_TICKS = 5;

    logic [95:0] times[RING];
    bit          primary_usable[RING];
    bit          secondary_usable[RING];
    longint      last_tick;
    tick_edge_t placed[$];
    // primary of the two cycles that may observe a snapshot tick
    logic [95:0] primary_early[longint];
    logic [95:0] primary_late[longint];
    bit          output_checks;
    output_sample_t outputs[$];

    // results
    int offsets_checked;
    int offsets_skipped;
    int registers_checked;
    int logs_checked;
    int outputs_checked;
    int seeds;
    // reseeds that a step surely held back in some reading
    int step_waits;
    bit step_held;

    function new(wtb_model handle);
      trim_change_t first;
      model = handle;
      checks = 0;
      errors = 0;
      reported = 0;
      sec_inc = model.sec_inc();
      first.tick = 0;
      first.trim = 0;
      trims.push_back(first);
      op_serial = model.op_serial;
      settled_until = SLOT_TICKS + 44;
      last_tick = -1;
      output_checks = 1'b0;
      offsets_checked = 0;
      offsets_skipped = 0;
      registers_checked = 0;
      logs_checked = 0;
      outputs_checked = 0;
      seeds = 0;
      step_waits = 0;
    endfunction

    function void fail(string message);
      errors++;
      reported++;
      if (reported <= 20) $display("ASSERTION FAILED: secondary model: %s at %0t", message, $realtime);
      if (reported == 20) $display("secondary model: further mismatches are counted, not printed");
    endfunction

    // Seeds

    // Both domains reset together: the snapshot has src_valid clear and the secondary starts from
    // zero. Which tick holds the zero depends on the arrival of the first snapshot, so every tick
    // from the snapshot tick to the next one is a reading. A step taken since the reset can make
    // the seed skip that snapshot, and the zero then arrives one snapshot later.
    function void seed_from_zero(longint first, longint last);
      sec_reading_t starts[$];
      sec_reading_t start;
      readings.delete();
      start.tick = first;
      start.value = '0;
      start.origin = "zero";
      starts.push_back(start);
      foreach (known_steps[s]) starts = with_step(starts, known_steps[s]);
      foreach (starts[i]) begin
        longint seeds_at[$];
        seed_ticks(starts[i], first, -1, -1, seeds_at);
        foreach (seeds_at[n])
          for (longint tick = seeds_at[n]; tick <= seeds_at[n] + last - first; tick++) begin
            sec_reading_t r;
            r = starts[i];
            r.tick = tick;
            r.origin = $sformatf("%s at tick %0d", starts[i].origin, tick);
            add_reading(readings, r);
          end
      end
      sec_inc = model.sec_inc();
      seeds++;
    endfunction

    // Reseed after a clk_ref stall on the secondary, with the output offset zero. The reseed is due
    // at the first snapshot tick j after the stop, and it sets secondary(j) to the interpolator of
    // the cycle that observes j, less lat. That value is secondary(j-1) plus the PRI_INC steps
    // taken since tick j-1, at least 5 because a tick closer than 5 cycles is not loaded, and
    // clamped at secondary(j). When j-1 is the last tick before the stop, the interpolator has
    // stood at that clamp through the stall. The testbench reads the tick count at the last edge
    // before or after the model counts it, so the stop tick is the one given or the next.
    //
    // A clk_sys stall from tick sys_stop to tick sys_start (-1 for none) leaves the interpolator
    // stale from the first tick observed after the restart until the primary load of the
    // sys_reload episode is done. A snapshot in that window carries src_stale, and the reseed
    // takes the next one instead. So it does for a snapshot that the step rule skips.
    function void reseed_after_stall(longint stop_tick, longint sys_stop = -1, longint sys_start = -1);
      sec_reading_t fresh[$];
      logic [95:0]  pri_inc;
      pri_inc = 96'(model.pri_inc());
      step_held = 1'b0;
      foreach (readings[i])
        for (longint last = stop_tick; last <= stop_tick + 1; last++) begin
          longint seeds_at[$];
          seed_ticks(readings[i], (last / SNAP_TICKS + 1) * SNAP_TICKS, sys_stop, sys_start, seeds_at);
          foreach (seeds_at[n]) reseed_at(readings[i], seeds_at[n], last, pri_inc, fresh);
        end
      if (step_held) step_waits++;
      readings = fresh;
      sec_inc = model.sec_inc();
      seeds++;
    endfunction

    // Snapshot ticks from due on that a seed of the reading may take. A snapshot that is surely
    // skipped passes the seed to the next one, and where the skip is known only to a few ticks
    // both are kept.
    function void seed_ticks(sec_reading_t reading, longint due, longint sys_stop, longint sys_start,
                             ref longint seeds_at[$]);
      longint j;
      bit     sure;
      bit     may;
      j = due;
      do begin
        skip_of(reading, j, sys_stop, sys_start, sure, may);
        if (!sure) seeds_at.push_back(j);
        j += SNAP_TICKS;
      end while (sure || may);
    endfunction

    function void skip_of(sec_reading_t reading, longint j, longint sys_stop, longint sys_start, output bit sure,
                          output bit may);
      sure = sys_stop >= 0 && stale_sure(j, sys_stop, sys_start);
      may = sys_stop >= 0 && stale_may(j, sys_stop, sys_start);
      foreach (reading.steps[s]) landing_skip(reading.steps[s].tick, j, sure, may);
      foreach (corrections[c]) landing_skip(corrections[c].tick, j, sure, may);
    endfunction

    static function bit stale_may(longint tick, longint sys_stop, longint sys_start);
      return tick >= sys_stop && tick <= sys_start + STALE_LAST_TICKS;
    endfunction

    static function bit stale_sure(longint tick, longint sys_stop, longint sys_start);
      return tick > sys_stop && tick <= sys_start + STALE_SURE_TICKS;
    endfunction

    // A skip by the step rule that is only possible keeps a reading with it and one without
    function void landing_skip(longint landing, longint j, inout bit sure, inout bit may);
      bit landing_sure;
      bit landing_may;
      step_rule(landing, j, landing_sure, landing_may);
      sure |= landing_sure;
      may |= landing_may;
      step_held |= landing_sure;
    endfunction

    // Readings of a reseed at snapshot tick j of one reading, last being the tick before the stop
    function void reseed_at(sec_reading_t reading, longint j, longint last, logic [95:0] pri_inc,
                            ref sec_reading_t fresh[$]);
      logic [95:0]  clamp;
      sec_reading_t r;
      clamp = value_of(reading, j);
      r = reading;
      r.tick = j;
      if (j - 1 > last)
        for (int steps = MIN_STEPS; value_of(reading, j - 1) + 96'(steps) * pri_inc < clamp; steps++) begin
          r.value = value_of(reading, j - 1) + 96'(steps) * pri_inc;
          r.origin = $sformatf("%s, reseeded at tick %0d, %0d steps past tick %0d", reading.origin, j, steps, j - 1);
          add_reading(fresh, r);
        end
      r.value = clamp;
      r.origin = $sformatf("%s, reseeded at tick %0d at the clamp", reading.origin, j);
      add_reading(fresh, r);
    endfunction

    // A new reading, unless an equal one is there. Steps that can no longer land on the reading or
    // hold back a seed are dropped first, so that readings that differ only in them are one.
    function void add_reading(ref sec_reading_t list[$], input sec_reading_t r);
      sec_correction_t kept[$];
      foreach (r.steps[s]) if (r.steps[s].tick + STEP_CLEAR_TICKS > r.tick) kept.push_back(r.steps[s]);
      r.steps = kept;
      foreach (list[i]) if (same_reading(list[i], r)) return;
      list.push_back(r);
    endfunction

    static function bit same_reading(sec_reading_t a, sec_reading_t b);
      if (a.tick != b.tick || a.value != b.value || a.steps.size() != b.steps.size()) return 1'b0;
      foreach (a.steps[s])
        if (a.steps[s].tick != b.steps[s].tick || a.steps[s].amount != b.steps[s].amount) return 1'b0;
      return 1'b1;
    endfunction

    // Steps

    // An accepted step or slew, seen at the clk_sys edge after the write
    function void follow_operations();
      if (model.op_serial == op_serial) return;
      op_serial = model.op_serial;
      if (model.op_last_kind == OP_KIND_SLEW && model.op_last_amount != 0) begin
        fail("slew accepted, which the secondary model does not follow");
      end else if (model.op_last_kind == OP_KIND_STEP) begin
        sec_step_t step;
        step.first = model.op_apply_first;
        step.last = model.op_apply_last;
        step.amount = 96'(model.op_last_amount) << 32;
        known_steps.push_back(step);
        readings = with_step(readings, step);
      end
    endfunction

    // Every reading once for each apply tick the step may have. The step lands on the tick after it.
    // A step of zero changes nothing, but it may still count for the step rule, so the readings
    // without it stay as well.
    function sec_reading_q with_step(sec_reading_t list[$], sec_step_t step);
      sec_reading_t forked[$];
      foreach (list[i]) begin
        if (step.amount == '0) add_reading(forked, list[i]);
        for (longint apply = step.first; apply <= step.last; apply++) begin
          sec_reading_t r;
          sec_correction_t landing;
          r = list[i];
          landing.tick = apply + 1;
          landing.amount = step.amount;
          r.steps.push_back(landing);
          r.origin = $sformatf("%s, step %0d ns applied at tick %0d", list[i].origin, step.amount[95:32], apply);
          add_reading(forked, r);
        end
      end
      return forked;
    endfunction

    // Trim schedule

    // A trim visible at slot position 41 first applies at 45. The next change can come 1,024 ticks
    // later, and a base correction one tick before that.
    function void set_trim(longint from_tick, longint trim);
      trim_change_t change;
      change.tick = from_tick;
      change.trim = trim;
      while (trims.size() > 1 && trims[$].tick >= from_tick) void'(trims.pop_back());
      if (trims[$].trim != trim) trims.push_back(change);
      settled_until = from_tick + SLOT_TICKS - 2;
    endfunction

    // Base correction in Q16.16 ns, added to the secondary from the given tick on
    function void add_correction(longint from_tick, longint hold_corr);
      sec_correction_t c;
      logic signed [95:0] amount;
      amount = 96'(signed'(hold_corr));
      c.tick = from_tick;
      c.amount = amount <<< 16;
      corrections.push_back(c);
    endfunction

    // The trim is frozen from here on
    function void hold();
      settled_until = 64'h7FFF_FFFF_FFFF_FFFF;
    endfunction

    // Secondary of a reading at tick k, which must not lie before its seed
    function logic [95:0] value_of(sec_reading_t r, longint k);
      logic [95:0] value;
      value = r.value + 96'(k - r.tick) * 96'(sec_inc);
      foreach (trims[i]) begin
        longint first;
        longint last;
        logic signed [95:0] trim;
        first = (trims[i].tick > r.tick + 1) ? trims[i].tick : r.tick + 1;
        last = (i + 1 < trims.size()) ? trims[i+1].tick - 1 : k;
        if (last > k) last = k;
        trim = 96'(signed'(trims[i].trim));
        if (last >= first) value += 96'(last - first + 1) * trim;
      end
      foreach (corrections[i])
        if (corrections[i].tick > r.tick && corrections[i].tick <= k) value += corrections[i].amount;
      foreach (r.steps[i])
        if (r.steps[i].tick > r.tick && r.steps[i].tick <= k) value += r.steps[i].amount;
      return value;
    endfunction

    function bit ready(longint k, string what);
      if (readings.size() == 0) begin
        fail($sformatf("%s: no seed of the secondary", what));
        return 1'b0;
      end
      if (model.sec_inc() != sec_inc) begin
        fail($sformatf("%s: SEC_INC changed to %h, which the secondary model does not follow", what,
                       model.sec_inc()));
        return 1'b0;
      end
      if (k > settled_until) begin
        fail($sformatf("%s: tick %0d beyond the trims known (tick %0d)", what, k, settled_until));
        return 1'b0;
      end
      foreach (readings[i])
        if (k < readings[i].tick) begin
          fail($sformatf("%s: tick %0d before the seed at tick %0d", what, k, readings[i].tick));
          return 1'b0;
        end
      return 1'b1;
    endfunction

    // Keep the readings that fit; fails when none does
    function void keep(bit fits[$], string message);
      sec_reading_t kept[$];
      checks++;
      foreach (fits[i]) if (fits[i]) kept.push_back(readings[i]);
      if (kept.size() == 0) fail($sformatf("%s, reading %s", message, readings[0].origin));
      else readings = kept;
    endfunction

    // XC_OFFSET of a pair: the primary of the observation cycle less the secondary and lat,
    // shifted right by 16 and saturated to 48 bits
    static function longint offset_of(logic [95:0] primary, logic [95:0] secondary, logic [95:0] lat);
      logic [95:0] difference;
      logic signed [95:0] shifted;
      difference = primary - secondary - lat;
      shifted = $signed(difference) >>> 16;
      if (shifted > 96'sh7FFF_FFFF_FFFF) shifted = 96'sh7FFF_FFFF_FFFF;
      if (shifted < -96'sh8000_0000_0000) shifted = -96'sh8000_0000_0000;
      return longint'(shifted[63:0]);
    endfunction

    // Observations

    // The pair of a snapshot tick, with offset sign-extended from 48 bits. It is judged only where
    // the output ran on the primary with no offset in both cycles that may have observed the tick.
    function void observe_offset(longint tick, longint offset);
      bit          fits[$];
      logic [95:0] lat;
      longint      expected;
      if (!primary_early.exists(tick)) begin
        offsets_skipped++;
        return;
      end
      if (!ready(tick, "XC_OFFSET")) return;
      lat = model.latency_lsb();
      foreach (readings[i]) begin
        logic [95:0] secondary;
        secondary = value_of(readings[i], tick);
        fits.push_back(offset_of(primary_early[tick], secondary, lat) == offset ||
                       offset_of(primary_late[tick], secondary, lat) == offset);
      end
      expected = offset_of(primary_early[tick], value_of(readings[0], tick), lat);
      keep(fits, $sformatf("pair of tick %0d: XC_OFFSET %0d, expected %0d or %0d (secondary %h)", tick, offset,
                           expected, offset_of(primary_late[tick], value_of(readings[0], tick), lat),
                           value_of(readings[0], tick)));
      offsets_checked++;
    endfunction

    // A word of SEC_TIME read while the tick count ran from first to last: word 0 is the fraction,
    // 1 and 2 the nanoseconds
    function void observe_register(longint first, longint last, int word, logic [31:0] data);
      bit          fits[$];
      logic [95:0] value;
      logic [95:0] last_value;
      if (!ready(last, "SEC_TIME")) return;
      foreach (readings[i]) begin
        bit fit;
        fit = 1'b0;
        for (longint k = first; k <= last; k++)
          if (k >= readings[i].tick) begin
            value = value_of(readings[i], k);
            if (value[32*word+:32] == data) fit = 1'b1;
          end
        fits.push_back(fit);
      end
      value = value_of(readings[0], first);
      last_value = value_of(readings[0], last);
      keep(fits, $sformatf("SEC_TIME word %0d read %h over ticks %0d to %0d, expected %h to %h", word, data, first,
                           last, value[32*word+:32], last_value[32*word+:32]));
      registers_checked++;
    endfunction

    // LOG_TIME of an entry confirmed at the edge of tick
    function void observe_log(longint tick, logic [63:0] time_ns);
      bit          fits[$];
      logic [95:0] value;
      if (!ready(tick, "LOG_TIME")) return;
      foreach (readings[i]) begin
        value = value_of(readings[i], tick);
        fits.push_back(value[95:32] == time_ns);
      end
      value = value_of(readings[0], tick);
      keep(fits, $sformatf("LOG_TIME %0d of the confirmation at tick %0d, expected %0d", time_ns, tick, value[95:32]));
      logs_checked++;
    endfunction

    // clk_sys side

    // Every cycle after the time scoreboard, with its cycle number and tick placement
    function void sys_edge(longint cycle, logic [95:0] time_value, logic time_valid, logic [5:0] status,
                           wtb_interp_tracker interp);
      int slot;
      follow_operations();
      slot = int'(cycle % RING);
      times[slot] = time_value;
      primary_usable[slot] = time_valid === 1'b1 && status === 6'b0;
      secondary_usable[slot] = time_valid === 1'b1 && status[0] === 1'b1 && status[3:1] === 3'b0;
      foreach (interp.edges[i])
        if (interp.edges[i].tick > last_tick) begin
          tick_edge_t p;
          p.tick = interp.edges[i].tick;
          p.cycle = interp.edges[i].cycle;
          placed.push_back(p);
          last_tick = p.tick;
        end
      while (placed.size() > 0 && cycle >= placed[0].cycle + OUTPUT_FIRST + 1) begin
        tick_edge_t p;
        p = placed.pop_front();
        take_tick(p);
      end
      judge_outputs();
    endfunction

    function void take_tick(tick_edge_t p);
      int first;
      int second;
      int position;
      if (p.tick % SNAP_TICKS == 0) begin
        first = int'((p.cycle + PRIMARY_FIRST) % RING);
        second = int'((p.cycle + PRIMARY_FIRST + 1) % RING);
        if (primary_usable[first] && primary_usable[second]) begin
          primary_early[p.tick] = times[first];
          primary_late[p.tick] = times[second];
        end
        if (primary_early.exists(p.tick - KEEP_TICKS)) begin
          primary_early.delete(p.tick - KEEP_TICKS);
          primary_late.delete(p.tick - KEEP_TICKS);
        end
      end
      position = int'(p.tick % SLOT_TICKS);
      first = int'((p.cycle + OUTPUT_FIRST) % RING);
      second = int'((p.cycle + OUTPUT_FIRST + 1) % RING);
      if (output_checks && secondary_usable[first] && secondary_usable[second] &&
          (position < CORRECTION_FIRST || position > CORRECTION_LAST)) begin
        output_sample_t s;
        s.tick = p.tick;
        s.early = times[first];
        s.late = times[second];
        outputs.push_back(s);
      end
    endfunction

    // On the secondary with no offset, the first interpolated value of tick k is
    // secondary(k) + lat + PRI_INC, in one of the two cycles that may start the tick
    function void judge_outputs();
      logic [95:0] lat;
      logic [95:0] pri_inc;
      lat = model.latency_lsb();
      pri_inc = 96'(model.pri_inc());
      while (outputs.size() > 0 && outputs[0].tick <= settled_until) begin
        output_sample_t s;
        bit             fits[$];
        logic [95:0]    expected;
        s = outputs.pop_front();
        if (!ready(s.tick, "output")) continue;
        foreach (readings[i]) begin
          expected = value_of(readings[i], s.tick) + lat + pri_inc;
          fits.push_back(s.early == expected || s.late == expected);
        end
        expected = value_of(readings[0], s.tick) + lat + pri_inc;
        keep(fits, $sformatf("tick %0d on the secondary: tb_time %h then %h, expected %h in one of them", s.tick,
                             s.early, s.late, expected));
        outputs_checked++;
      end
    endfunction

    function void start_output_checks();
      output_checks = 1'b1;
    endfunction

    function void stop_output_checks();
      output_checks = 1'b0;
      outputs.delete();
    endfunction

    // clk_ref reset: the tick count restarts and the secondary waits for its seed
    function void ref_reset();
      last_tick = -1;
      placed.delete();
      primary_early.delete();
      primary_late.delete();
      outputs.delete();
      readings.delete();
      known_steps.delete();
    endfunction

    function void report();
      $display("secondary model: %0d seeds (%0d held back by a step), %0d pairs checked exactly (%0d without a primary at the ports), %0d SEC_TIME words, %0d log times, %0d ticks of the output on the secondary, %0d mismatches",
               seeds, step_waits, offsets_checked, offsets_skipped, registers_checked, logs_checked, outputs_checked,
               errors);
      foreach (readings[i]) $display("secondary model: reading left, %s", readings[i].origin);
    endfunction
  endclass

endpackage

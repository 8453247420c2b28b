// Secondary interpolator in clk_sys. On every observed tick with a valid bundle it loads
// secondary(k) plus the latency and then adds the primary increment each cycle, but it
// never passes secondary(k+1) plus the latency: we count the distance left to that clamp
// and stop there, so with clk_sys fast it holds and with clk_sys slow the next load steps
// it forward. The exact distance takes three cycles to form, so for the first four cycles
// after a load we step on a quick check of its whole nanoseconds, or hold if that fails.
// A lowered latency freezes the value until a prepared load no longer lies below it.
module wtb_interp
  import wtb_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               tick,
    input  logic               sec_valid,
    input  time_t              sec_time,
    input  time_t              sec_next,
    input  logic               hold_corr_valid,
    input  logic               hold_corr_new,
    input  logic signed [31:0] hold_corr,
    input  inc_t               inc,
    input  logic        [31:0] latency,
    output time_t              value,
    output logic               loaded,
    output logic               full_step,
    output logic               corr_apply,
    output logic               corr_next,
    output logic signed [31:0] corr
);

  localparam int unsigned SPAN_W = INC_W;
  localparam int unsigned HIGH_W = TIME_W - SPAN_W;
  localparam int unsigned MID_W = SPAN_W - SEG_W;
  localparam int unsigned CORR_W = 32;
  localparam int unsigned LAT_SHIFT = FRAC_W - OFFSET_FRAC_W;
  localparam int unsigned MULT_W = INC_W + 3;
  localparam int unsigned MULT_HIGH_W = MULT_W - SEG_W;
  localparam int unsigned WIDE_W = MULT_W + 1;
  localparam int unsigned WIDE_HIGH_W = WIDE_W - SEG_W;
  localparam int unsigned HALF_SEG_W = SEG_W / 2;
  localparam int unsigned READY_CYCLES = 5;
  localparam int unsigned READY_W = $clog2(READY_CYCLES + 1);
  localparam int unsigned LOAD_STAGES = 3;
  localparam int unsigned PLUS_LOW_W = SEG_W - MID_W;

  typedef logic [SPAN_W-1:0] span_t;
  typedef logic [SEG_W-1:0] seg_t;
  typedef logic [WIDE_W-1:0] wide_t;
  typedef logic [MULT_W-1:0] mult_t;

  // Wide sums are carry-select adds: the carry of the low 16 bits picks one of two sums of the
  // next 16, and the carry out of those picks one of two upper sums. A plain 32-bit ripple
  // below the select left the tracking step at the edge of the clk_sys period.
  function automatic wide_t split_add(wide_t a, wide_t b, logic carry_in);
    logic [HALF_SEG_W:0] low;
    logic [HALF_SEG_W:0] mid;
    logic [HALF_SEG_W:0] mid_plus;
    logic [HALF_SEG_W:0] mid_sum;
    logic [WIDE_HIGH_W-1:0] high;
    logic [WIDE_HIGH_W-1:0] high_plus;
    low = {1'b0, a[HALF_SEG_W-1:0]} + {1'b0, b[HALF_SEG_W-1:0]} + (HALF_SEG_W + 1)'(carry_in);
    mid = {1'b0, a[SEG_W-1:HALF_SEG_W]} + {1'b0, b[SEG_W-1:HALF_SEG_W]};
    mid_plus = {1'b0, a[SEG_W-1:HALF_SEG_W]} + {1'b0, b[SEG_W-1:HALF_SEG_W]} + 1'b1;
    mid_sum = low[HALF_SEG_W] ? mid_plus : mid;
    high = a[WIDE_W-1:SEG_W] + b[WIDE_W-1:SEG_W];
    high_plus = a[WIDE_W-1:SEG_W] + b[WIDE_W-1:SEG_W] + 1'b1;
    return {mid_sum[HALF_SEG_W] ? high_plus : high, mid_sum[HALF_SEG_W-1:0], low[HALF_SEG_W-1:0]};
  endfunction

  // Cycles since the last tick, saturating
  logic [READY_W-1:0] since_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_q <= '0;
    end else if (tick) begin
      since_q <= READY_W'(1);
    end else if ((since_q != '0) && (since_q != READY_W'(READY_CYCLES))) begin
      since_q <= since_q + 1'b1;
    end
  end

  // Everything the next load needs is formed in segments after each tick: the next base
  // (secondary(k+1) plus the latency), the low 40 bits of that base plus one increment
  // with their carry out, the high part plus one for that carry, and five and six
  // increments. The increment is frozen at the tick, so one load never mixes two
  // increments.
  seg_t                    latency_low;
  logic  [        SEG_W:0] next0_sum;
  logic  [        SEG_W:0] next1_sum;
  logic  [        SEG_W:0] step0_sum;
  logic  [        MID_W:0] step_mid_sum;
  logic  [        SEG_W:0] times5_low;
  logic  [        SEG_W:0] times6_low;
  seg_t                    next0_q;
  seg_t                    next1_q;
  seg_t                    next2_q;
  logic                    next_carry0_q;
  logic                    next_carry1_q;
  seg_t                    step0_q;
  logic  [      MID_W-1:0] step_mid_q;
  logic                    step_carry0_q;
  logic                    step_plus_q;
  time_t                   next_sec_q;
  logic                    next_sec_valid_q;
  inc_t                    tick_inc_q;
  logic  [ PLUS_LOW_W-1:0] plus_low_q;
  logic                    plus_carry_q;
  seg_t                    plus_high_q;
  seg_t                    times5_low_q;
  seg_t                    times6_low_q;
  logic                    times5_carry_q;
  logic                    times6_carry_q;
  mult_t                   times5_q;
  mult_t                   times6_q;
  logic  [MULT_HIGH_W-1:0] quick_limit_q;
  mult_t                   times4;
  mult_t                   times2;
  time_t                   next_base;
  span_t                   next_base_step;
  logic  [     HIGH_W-1:0] next_high_plus;
  logic                    next_ready;

  // The high segment of the base is formed a cycle after the tick, so it takes the latency
  // latched at the tick. Otherwise a commit in that cycle would mix two latencies.
  logic  [           31:0] tick_latency_q;
  seg_t                    latency_high;

  assign latency_low = latency << LAT_SHIFT;
  assign latency_high = SEG_W'(tick_latency_q >> (SEG_W - LAT_SHIFT));
  assign times4 = MULT_W'({tick_inc_q, 2'b00});
  assign times2 = MULT_W'({tick_inc_q, 1'b0});
  assign next0_sum = {1'b0, sec_next[SEG_W-1:0]} + {1'b0, latency_low};
  assign next1_sum = {1'b0, next_sec_q[2*SEG_W-1:SEG_W]} +
      {1'b0, latency_high} + (SEG_W + 1)'(next_carry0_q);
  assign step0_sum = {1'b0, next0_q} + {1'b0, tick_inc_q[SEG_W-1:0]};
  assign times5_low = {1'b0, times4[SEG_W-1:0]} + {1'b0, tick_inc_q[SEG_W-1:0]};
  assign times6_low = {1'b0, times4[SEG_W-1:0]} + {1'b0, times2[SEG_W-1:0]};
  assign step_mid_sum = {1'b0, next1_q[MID_W-1:0]} + {1'b0, tick_inc_q[INC_W-1:SEG_W]} +
      (MID_W + 1)'(step_carry0_q);
  assign next_base = {next2_q, next1_q, next0_q};
  assign next_base_step = {step_mid_q, step0_q};
  assign next_high_plus = {plus_high_q, plus_low_q};
  assign next_ready = (since_q == READY_W'(READY_CYCLES)) && next_sec_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next0_q          <= '0;
      next1_q          <= '0;
      next2_q          <= '0;
      next_carry0_q    <= 1'b0;
      next_carry1_q    <= 1'b0;
      step0_q          <= '0;
      step_mid_q       <= '0;
      step_carry0_q    <= 1'b0;
      step_plus_q      <= 1'b0;
      next_sec_q       <= '0;
      next_sec_valid_q <= 1'b0;
      tick_inc_q       <= '0;
      plus_low_q       <= '0;
      plus_carry_q     <= 1'b0;
      plus_high_q      <= '0;
      times5_low_q     <= '0;
      times6_low_q     <= '0;
      times5_carry_q   <= 1'b0;
      times6_carry_q   <= 1'b0;
      times5_q         <= '0;
      times6_q         <= '0;
      quick_limit_q    <= '0;
      tick_latency_q   <= '0;
    end else if (tick) begin
      tick_latency_q   <= latency;
      next0_q          <= next0_sum[SEG_W-1:0];
      next_carry0_q    <= next0_sum[SEG_W];
      next_sec_q       <= sec_next;
      next_sec_valid_q <= sec_valid;
      tick_inc_q       <= inc;
    end else begin
      unique case (since_q)
        READY_W'(1): begin
          next1_q        <= next1_sum[SEG_W-1:0];
          next_carry1_q  <= next1_sum[SEG_W];
          step0_q        <= step0_sum[SEG_W-1:0];
          step_carry0_q  <= step0_sum[SEG_W];
          times5_low_q   <= times5_low[SEG_W-1:0];
          times6_low_q   <= times6_low[SEG_W-1:0];
          times5_carry_q <= times5_low[SEG_W];
          times6_carry_q <= times6_low[SEG_W];
        end
        READY_W'(2): begin
          next2_q <= next_sec_q[3*SEG_W-1:2*SEG_W] + SEG_W'(next_carry1_q);
          step_mid_q <= step_mid_sum[MID_W-1:0];
          step_plus_q <= step_mid_sum[MID_W];
          times5_q <= {
            times4[MULT_W-1:SEG_W] + MULT_HIGH_W'(tick_inc_q[INC_W-1:SEG_W]) +
                MULT_HIGH_W'(times5_carry_q),
            times5_low_q
          };
          times6_q <= {
            times4[MULT_W-1:SEG_W] + times2[MULT_W-1:SEG_W] + MULT_HIGH_W'(times6_carry_q),
            times6_low_q
          };
          // four increments rounded up to whole nanoseconds
          quick_limit_q <= times4[MULT_W-1:SEG_W] + MULT_HIGH_W'(times4[SEG_W-1:0] != '0);
        end
        READY_W'(3): begin
          plus_low_q   <= next1_q[SEG_W-1:MID_W] + 1'b1;
          plus_carry_q <= &next1_q[SEG_W-1:MID_W];
        end
        READY_W'(4): begin
          plus_high_q <= next2_q + SEG_W'(plus_carry_q);
        end
        default: ;
      endcase
    end
  end

  logic            load;
  logic            load_ready;

  // Latency freeze. A lowered latency would pull the next load below the value reached, so
  // the value stops where it is and ticks do not load until the prepared base, compared
  // with the frozen value three cycles after a tick, is no lower. Only a base prepared
  // from a tick seen while frozen, with no later lowering, can release the value, because
  // any other one may still carry the old latency.
  logic [    31:0] latency_prev_q;
  logic            frozen_q;
  logic [SEGS-1:0] base_less_q;
  logic [SEGS-1:1] base_equal_q;
  logic            tick_frozen_q;
  logic            release_q;
  logic            base_below;
  logic            lowering;
  logic            frozen;

  assign lowering = latency < latency_prev_q;
  assign frozen = frozen_q || lowering;

  assign base_below = base_less_q[2] || (base_equal_q[2] && (base_less_q[1] ||
      (base_equal_q[1] && base_less_q[0])));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latency_prev_q <= '0;
      frozen_q       <= 1'b0;
      base_less_q    <= '0;
      base_equal_q   <= '0;
      tick_frozen_q  <= 1'b0;
      release_q      <= 1'b0;
    end else begin
      latency_prev_q <= latency;
      if (lowering) begin
        frozen_q <= 1'b1;
      end else if (load) begin
        frozen_q <= 1'b0;
      end
      if (since_q == READY_W'(3)) begin
        for (int unsigned i = 0; i < SEGS; i++) begin
          base_less_q[i] <= next_base[i*SEG_W+:SEG_W] < value[i*SEG_W+:SEG_W];
        end
        for (int unsigned i = 1; i < SEGS; i++) begin
          base_equal_q[i] <= next_base[i*SEG_W+:SEG_W] == value[i*SEG_W+:SEG_W];
        end
      end
      if (tick) begin
        tick_frozen_q <= frozen;
      end else if (lowering) begin
        tick_frozen_q <= 1'b0;
      end
      if (tick || lowering) begin
        release_q <= 1'b0;
      end else if (since_q == READY_W'(4)) begin
        release_q <= tick_frozen_q && !base_below;
      end
    end
  end

  // A tick loads only if its value is the one prepared after the previous tick. Any other
  // tick (the first one, one after a skipped count or after a reseed, or one that came
  // too soon) is not loaded, and the interpolator stays at its clamp until the next tick.
  assign load_ready = tick && sec_valid && next_ready && (sec_time == next_sec_q);
  assign load = load_ready && !lowering && (!frozen_q || release_q);

  // Quick check: the whole nanoseconds of next - time, less one for a borrow from the
  // fraction, cover four increments. A tick with a holdover correction always fails it.
  logic [MID_W-1:0] quick_ns;
  logic             quick_ok;

  assign quick_ns = sec_next[SPAN_W-1:SEG_W] - sec_time[SPAN_W-1:SEG_W];
  assign quick_ok = !hold_corr_valid && (MULT_HIGH_W'(quick_ns) > quick_limit_q);

  // Holdover corrections. The bridge flags a correction at the first observed tick that shows
  // its parity, which is the tick with hold_corr_valid unless clk_sys skipped that one. Only
  // that tick's clamp stays on the uncorrected value, and the offset takes the correction up at
  // the next load. A tick that does not load keeps it waiting (a skip, too soon, or frozen),
  // and a second correction in that time adds to it.
  //
  // A tick without a valid secondary drops a waiting correction. The secondary is then
  // unseeded or reseeding, and a seed taken from the source time never holds a correction that
  // the interpolator has not loaded, so taking it up later would step the output.
  logic                     corr_pending_q;
  logic signed [CORR_W-1:0] corr_pending_value_q;
  logic                     corr_apply_q;
  logic signed [CORR_W-1:0] corr_q;
  logic                     corr_arrives;
  logic signed [  CORR_W:0] corr_total;
  logic signed [CORR_W-1:0] corr_added;

  assign corr_arrives = tick && hold_corr_new;
  assign corr_total = {corr_pending_value_q[CORR_W-1], corr_pending_value_q} +
      {hold_corr[CORR_W-1], hold_corr};

  // saturate the sum of two waiting corrections
  always_comb begin
    if (corr_total[CORR_W] != corr_total[CORR_W-1]) begin
      corr_added = {corr_total[CORR_W], {(CORR_W - 1) {!corr_total[CORR_W]}}};
    end else begin
      corr_added = corr_total[CORR_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_pending_q       <= 1'b0;
      corr_pending_value_q <= '0;
      corr_apply_q         <= 1'b0;
      corr_q               <= '0;
    end else begin
      corr_apply_q <= load && corr_pending_q;
      if (load) begin
        corr_q <= corr_pending_value_q;
      end
      if (tick && !sec_valid) begin
        corr_pending_q <= 1'b0;
      end else if (load) begin
        corr_pending_q       <= corr_arrives;
        corr_pending_value_q <= hold_corr;
      end else if (corr_arrives) begin
        corr_pending_q       <= 1'b1;
        corr_pending_value_q <= corr_pending_q ? corr_added : hold_corr;
      end
    end
  end

  // Exact distance, stage 0: next - time - correction through a carry-save layer, low
  // segment. The distance is kept modulo 2^40, which only shortens it after a large
  // step, so the clamp can only come early, never late.
  span_t                   corr_span;
  span_t                   diff_a;
  span_t                   diff_b;
  span_t                   diff_c;
  span_t                   diff_sum;
  logic  [     SPAN_W-2:0] diff_carry;
  logic  [        SEG_W:0] diff_low;
  logic  [LOAD_STAGES-1:0] load_stage_q;
  seg_t                    diff_low_q;
  logic                    diff_carry_q;
  logic  [      MID_W-1:0] diff_sum_high_q;
  logic  [      MID_W-1:0] diff_carry_high_q;
  mult_t                   times5_load_q;
  mult_t                   times6_load_q;

  assign corr_span = hold_corr_valid ? {hold_corr[SPAN_W-LAT_SHIFT-1:0], {LAT_SHIFT{1'b0}}} : '0;
  assign diff_a = sec_next[SPAN_W-1:0];
  assign diff_b = ~sec_time[SPAN_W-1:0];
  assign diff_c = ~corr_span;
  assign diff_sum = diff_a ^ diff_b ^ diff_c;
  assign diff_carry = (diff_a[SPAN_W-2:0] & diff_b[SPAN_W-2:0]) |
      (diff_a[SPAN_W-2:0] & diff_c[SPAN_W-2:0]) | (diff_b[SPAN_W-2:0] & diff_c[SPAN_W-2:0]);
  assign diff_low = {1'b0, diff_sum[SEG_W-1:0]} + {1'b0, diff_carry[SEG_W-2:0], 1'b1} +
      (SEG_W + 1)'(1);

  // Stage 1: high segment. Stage 2: compare with one, five and six increments.
  inc_t  step_inc_q;
  span_t span_new_q;
  wide_t span_wide;
  wide_t fit_inc_diff;
  wide_t fit_five_diff;
  wide_t probe_first;
  logic  fit_inc_q;
  logic  fit_five_q;
  wide_t probe_first_q;

  assign span_wide     = WIDE_W'(span_new_q);
  assign fit_inc_diff  = split_add(span_wide, ~WIDE_W'(step_inc_q), 1'b1);
  assign fit_five_diff = split_add(span_wide, ~WIDE_W'(times5_load_q), 1'b1);
  assign probe_first   = split_add(span_wide, ~WIDE_W'(times6_load_q), 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_stage_q      <= '0;
      diff_low_q        <= '0;
      diff_carry_q      <= 1'b0;
      diff_sum_high_q   <= '0;
      diff_carry_high_q <= '0;
      times5_load_q     <= '0;
      times6_load_q     <= '0;
      span_new_q        <= '0;
      fit_inc_q         <= 1'b0;
      fit_five_q        <= 1'b0;
      probe_first_q     <= '0;
    end else begin
      load_stage_q <= {load_stage_q[LOAD_STAGES-2:0], load};
      if (load) begin
        diff_low_q        <= diff_low[SEG_W-1:0];
        diff_carry_q      <= diff_low[SEG_W];
        diff_sum_high_q   <= diff_sum[SPAN_W-1:SEG_W];
        diff_carry_high_q <= diff_carry[SPAN_W-2:SEG_W-1];
        times5_load_q     <= times5_q;
        times6_load_q     <= times6_q;
      end
      if (load_stage_q[0]) begin
        span_new_q <= {diff_sum_high_q + diff_carry_high_q + MID_W'(diff_carry_q), diff_low_q};
      end
      if (load_stage_q[1]) begin
        fit_inc_q     <= !fit_inc_diff[WIDE_W-1];
        fit_five_q    <= !fit_five_diff[WIDE_W-1];
        probe_first_q <= probe_first;
      end
    end
  end

  // Running distance. delta is how far the value of the next cycle is ahead of its base,
  // and probe is the distance left after one more increment, so its sign decides each
  // step a cycle ahead. In the early cycles after a load we step on the quick check
  // alone, and stage 3 puts in the exact values for the fifth cycle on.
  span_t              delta_step;
  wide_t              probe_step;
  span_t              base_low_q;
  logic  [HIGH_W-1:0] base_high_q;
  logic  [HIGH_W-1:0] base_plus_q;
  span_t              span_q;
  span_t              delta_q;
  wide_t              probe_q;
  logic               delta_full_q;
  logic               early_q;
  logic               early_step_q;
  logic               tracking_q;

  assign delta_step = SPAN_W'(split_add(WIDE_W'(delta_q), WIDE_W'(step_inc_q), 1'b0));
  assign probe_step = split_add(probe_q, ~WIDE_W'(step_inc_q), 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_low_q   <= '0;
      base_high_q  <= '0;
      base_plus_q  <= '0;
      span_q       <= '0;
      delta_q      <= '0;
      probe_q      <= '0;
      step_inc_q   <= '0;
      delta_full_q <= 1'b0;
      early_q      <= 1'b0;
      early_step_q <= 1'b0;
      tracking_q   <= 1'b0;
    end else if (load) begin
      base_low_q   <= next_base[SPAN_W-1:0];
      base_high_q  <= next_base[TIME_W-1:SPAN_W];
      base_plus_q  <= next_high_plus;
      delta_q      <= quick_ok ? SPAN_W'({tick_inc_q, 1'b0}) : '0;
      step_inc_q   <= tick_inc_q;
      delta_full_q <= quick_ok;
      early_q      <= 1'b1;
      early_step_q <= quick_ok;
      tracking_q   <= 1'b1;
    end else if (load_stage_q[LOAD_STAGES-1]) begin
      span_q       <= span_new_q;
      delta_q      <= fit_five_q ? times5_load_q[SPAN_W-1:0] : span_new_q;
      probe_q      <= probe_first_q;
      delta_full_q <= early_step_q ? fit_five_q : fit_inc_q;
      early_q      <= 1'b0;
    end else if (early_q) begin
      if (early_step_q) begin
        delta_q <= delta_step;
      end
      delta_full_q <= early_step_q;
    end else if (tracking_q) begin
      delta_full_q <= !probe_q[WIDE_W-1];
      if (!probe_q[WIDE_W-1]) begin
        delta_q <= delta_step;
        probe_q <= probe_step;
      end else begin
        delta_q <= span_q;
      end
    end
  end

  // Value register: base plus delta. Only the low 40 bits and the carry out of them are
  // registered, and the high part picks the base or the base plus one after the flops,
  // so the carry never fans out before a register. At a load it takes the prepared base,
  // or that base plus one increment, whose carry into bit 40 was found after the tick.
  wide_t value_low;
  span_t value_low_q;
  logic  value_plus_q;
  logic  loaded_q;
  logic  full_q;

  assign value_low = split_add(WIDE_W'(base_low_q), WIDE_W'(delta_q), 1'b0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value_low_q  <= '0;
      value_plus_q <= 1'b0;
      loaded_q     <= 1'b0;
      full_q       <= 1'b0;
    end else if (load) begin
      value_low_q  <= quick_ok ? next_base_step : next_base[SPAN_W-1:0];
      value_plus_q <= quick_ok && step_plus_q;
      loaded_q     <= 1'b1;
      full_q       <= quick_ok;
    end else if (frozen) begin
      full_q <= 1'b0;
    end else begin
      value_low_q  <= value_low[SPAN_W-1:0];
      value_plus_q <= value_low[SPAN_W];
      full_q       <= delta_full_q;
    end
  end

  assign value      = {value_plus_q ? base_plus_q : base_high_q, value_low_q};
  assign loaded     = loaded_q;
  assign full_step  = full_q;
  assign corr_apply = corr_apply_q;
  assign corr_next  = load && corr_pending_q;
  assign corr       = corr_q;

endmodule

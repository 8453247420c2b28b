// Discipline servo on clk_ref
// Once per slot, at a fixed tick after the boundary, we run a PI step on the offset of the
// slot-boundary pair and set the trim that the secondary adds to its nominal increment. Every
// slot also writes the integrator, our frequency estimate, and the running sum of the trims in
// force into a history. On entering holdover we go back to the estimate from before the
// confirming check's window and hand the phase that the later trims added to the secondary as
// a base correction. Configuration loads
// shift the trim, so a nominal increment change keeps the effective increment and a primary
// increment change is fed forward.
module wtb_servo
  import wtb_pkg::*;
#(
    parameter int unsigned TICK_LOW_W = SLOT_TICKS_LOG2 + SLOT_IDX_W
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
           wtb_cfg_if.dst                          cfg,
    input  logic                 [ TICK_LOW_W-1:0] tick_count,
    // cross-check
    input  offset_t                                offset,
    input  logic                                   offset_valid,
    input  tick_num_t                              offset_tick,
    input  logic                                   offset_on_secondary,
    // fault unit and detector
    input  logic                                   failover_req,
    input  logic                                   fault_fast,
    input  logic                                   fault_slow,
    input  logic                                   fault_phase,
    input  logic                 [ SLOT_IDX_W-1:0] first_fast_slot,
    input  logic                 [ SLOT_IDX_W-1:0] first_slow_slot,
    input  logic                 [ SLOT_IDX_W-1:0] first_phase_slot,
    // vote: the secondary is blamed
    input  logic                                   sec_distrusted,
    // secondary timer
    output trim_t                                  trim,
    output logic signed          [BASE_CORR_W-1:0] base_corr,
    output logic                                   base_corr_valid,
    // bundle fields of the next tick
    output logic signed          [HOLD_CORR_W-1:0] hold_corr,
    output logic                                   hold_corr_valid,
    output logic                                   holdover,
    output logic                                   sat_fault,
           wtb_ref_stat_if.servo                   stat
);

  localparam int unsigned PHASE_W = SLOT_TICKS_LOG2;
  localparam logic [PHASE_W-1:0] CAPTURE_LAST = PHASE_W'(24);
  localparam logic [PHASE_W-1:0] DECIDE_TICK = PHASE_W'(32);
  localparam logic [PHASE_W-1:0] APPLY_TICK = PHASE_W'(40);
  localparam logic [PHASE_W-1:0] PHASE_LAST = '1;

  localparam int unsigned GUARD_W = 16;
  localparam int unsigned ERR_W = 32;
  localparam int unsigned PROD_W = ERR_W + GAIN_W + 1;
  localparam int unsigned SCALED_W = PROD_W + GUARD_W;
  localparam int unsigned DELTA_W = INC_W + 1;
  localparam int unsigned ACC_W = DELTA_W + GUARD_W + 3;
  localparam int unsigned HIST_W = INC_W;
  localparam int unsigned EXPECT_W = $bits(DET_EXPECT_RESET) + 1;
  localparam int unsigned FF_PROD_W = DELTA_W + EXPECT_W;
  localparam int unsigned FF_SHIFT = SLOT_TICKS_LOG2 + 16;
  localparam int unsigned CORR_SHIFT = GUARD_W - SLOT_TICKS_LOG2;
  localparam int unsigned DEPTH = TRIM_HIST_DEPTH;
  localparam int unsigned AGE_W = $clog2(DEPTH + 1);
  localparam int unsigned REACH_W = 8;
  localparam int unsigned AGE_LIMIT = 128;
  localparam int unsigned WIN_SPAN_W = 7;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [ERR_W-1:0] err_t;

  localparam delta_t DELTA_MAX = {1'b0, {(DELTA_W - 1) {1'b1}}};
  typedef logic signed [PROD_W-1:0] prod_t;

  typedef enum logic [1:0] {
    STEP_KEEP   = 2'd0,
    STEP_UPDATE = 2'd1,
    STEP_ENTER  = 2'd2
  } step_e;

  typedef enum logic [1:0] {
    CAUSE_OTHER = 2'd0,
    CAUSE_FAST  = 2'd1,
    CAUSE_SLOW  = 2'd2,
    CAUSE_PHASE = 2'd3
  } cause_e;

  // Arithmetic helpers
  function automatic acc_t clamp_acc(acc_t value, acc_t bound);
    if (value > bound) return bound;
    if (value < -bound) return -bound;
    return value;
  endfunction

  function automatic logic reaches(acc_t value, acc_t bound);
    return (value >= bound) || (value <= -bound);
  endfunction

  function automatic err_t saturate_err(offset_t value);
    offset_t limit_hi;
    offset_t limit_lo;
    limit_hi = offset_t'({1'b0, {(ERR_W - 1) {1'b1}}});
    limit_lo = -limit_hi - offset_t'(1);
    if (value > limit_hi) return err_t'(limit_hi);
    if (value < limit_lo) return err_t'(limit_lo);
    return err_t'(value);
  endfunction

  // Gain mantissa times error, in units of 2^-(32+GUARD_W) ns per tick
  function automatic acc_t scale_gain(prod_t product, logic [GAIN_SHIFT_W-1:0] shift);
    logic signed [SCALED_W-1:0] wide;
    logic signed [SCALED_W-1:0] limit;
    wide  = SCALED_W'(product) <<< GUARD_W;
    wide  = wide >>> shift;
    limit = SCALED_W'({1'b0, {(ACC_W - 1) {1'b1}}});
    if (wide > limit) return acc_t'(limit);
    if (wide < -limit) return acc_t'(-limit);
    return acc_t'(wide);
  endfunction

  function automatic logic [WIN_SPAN_W-1:0] window_slots(logic [WIN_W-1:0] win);
    logic [WIN_W-1:0] bounded;
    bounded = win;
    if (win < WIN_W'(WIN_LOG2_MIN)) bounded = WIN_W'(WIN_LOG2_MIN);
    if (win > WIN_W'(WIN_LOG2_MAX)) bounded = WIN_W'(WIN_LOG2_MAX);
    return WIN_SPAN_W'(1) << (bounded - WIN_W'(WIN_LOG2_MIN));
  endfunction

  // Slots back from the current one to the window start of a check, saturating
  function automatic logic [REACH_W-1:0] reach_of(
      logic [SLOT_IDX_W-1:0] current, logic [SLOT_IDX_W-1:0] first, logic [WIN_SPAN_W-1:0] span);
    logic [SLOT_IDX_W-1:0] age;
    age = current - first;
    if (age >= SLOT_IDX_W'(AGE_LIMIT)) return '1;
    return REACH_W'(age) + REACH_W'(span);
  endfunction

  // Slot position
  logic [   PHASE_W-1:0] phase;
  logic [SLOT_IDX_W-1:0] slot;
  logic                  capture_window;
  logic                  decide;
  logic                  apply;

  assign phase          = tick_count[PHASE_W-1:0];
  assign slot           = tick_count[TICK_LOW_W-1:PHASE_W];
  assign capture_window = (phase != '0) && (phase <= CAPTURE_LAST);
  assign decide         = phase == DECIDE_TICK;
  assign apply          = phase == APPLY_TICK;

  // Clamp bound, capped at the largest trim
  trim_t limit;
  acc_t  limit_acc;
  acc_t  limit_integ;
  logic  servo_on;

  assign limit = cfg.active.servo_clamp[TRIM_W-1] ? trim_t'({1'b0, {(TRIM_W - 1) {1'b1}}}) :
      trim_t'(cfg.active.servo_clamp);
  assign limit_acc = acc_t'(limit);
  assign limit_integ = acc_t'(limit) <<< GUARD_W;
  assign servo_on = (cfg.active.servo_kp != '0) || (cfg.active.servo_ki != '0);

  // Pairs
  //
  // Every usable pair tells us where the output is. Only the pair of the slot boundary,
  // arriving within CAPTURE_LAST ticks of it, feeds the loop.
  logic pair_seen_q;
  logic on_secondary_q;
  err_t err_q;
  logic err_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_seen_q    <= 1'b0;
      on_secondary_q <= 1'b0;
      err_q          <= '0;
      err_valid_q    <= 1'b0;
    end else begin
      if (offset_valid) begin
        pair_seen_q    <= 1'b1;
        on_secondary_q <= offset_on_secondary;
      end
      if (phase == '0) begin
        err_valid_q <= 1'b0;
      end else if (offset_valid && capture_window && (offset_tick == '0)) begin
        err_q       <= saturate_err(offset);
        err_valid_q <= !offset_on_secondary;
      end
    end
  end

  // Windows of the evaluation at the coming boundary, taken before a load there
  logic [WIN_W-1:0] fast_win_q;
  logic [WIN_W-1:0] slow_win_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fast_win_q <= WIN_W'(WIN_LOG2_MIN);
      slow_win_q <= WIN_W'(WIN_LOG2_MAX);
    end else if (phase == PHASE_LAST) begin
      fast_win_q <= cfg.active.det_fast_win;
      slow_win_q <= cfg.active.det_slow_win;
    end
  end

  // Load shifts
  //
  // The first load after the ref reset is the reload of the active set and is taken as it
  // is. From then on a nominal increment change moves the trim the other way in the load
  // cycle itself, because the secondary sees the new nominal in that same cycle.
  logic   absorb_armed_q;
  inc_t   sec_inc_seen_q;
  inc_t   pri_inc_seen_q;
  logic   absorb;
  delta_t sec_delta;

  assign absorb    = cfg.load && absorb_armed_q && servo_on;
  assign sec_delta = absorb ? delta_t'(cfg.active.sec_inc) - delta_t'(sec_inc_seen_q) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      absorb_armed_q <= 1'b0;
      sec_inc_seen_q <= SEC_INC_RESET;
      pri_inc_seen_q <= PRI_INC_RESET;
    end else begin
      sec_inc_seen_q <= cfg.active.sec_inc;
      pri_inc_seen_q <= cfg.active.pri_inc;
      if (cfg.load) begin
        absorb_armed_q <= 1'b1;
      end
    end
  end

  // Primary increment feed-forward: delta times expected sys cycles per tick
  logic                        feed_start;
  logic                        feed_stage_q;
  logic                        feed_apply_q;
  delta_t                      feed_delta_q;
  logic        [ EXPECT_W-1:0] feed_expect_q;
  logic signed [FF_PROD_W-1:0] feed_product_q;
  logic signed [FF_PROD_W-1:0] feed_rounded;

  localparam logic signed [FF_PROD_W-1:0] FEED_HALF = FF_PROD_W'(1) <<< (FF_SHIFT - 1);
  delta_t feed_shift;

  assign feed_start   = absorb && (cfg.active.pri_inc != pri_inc_seen_q);
  assign feed_rounded = (feed_product_q + FEED_HALF) >>> FF_SHIFT;

  always_comb begin
    feed_shift = delta_t'(feed_rounded);
    if (feed_rounded > FF_PROD_W'(DELTA_MAX)) begin
      feed_shift = DELTA_MAX;
    end else if (feed_rounded < -FF_PROD_W'(DELTA_MAX)) begin
      feed_shift = -DELTA_MAX;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feed_stage_q   <= 1'b0;
      feed_apply_q   <= 1'b0;
      feed_delta_q   <= '0;
      feed_expect_q  <= '0;
      feed_product_q <= '0;
    end else begin
      feed_stage_q <= feed_start;
      feed_apply_q <= feed_stage_q;
      if (feed_start) begin
        feed_delta_q  <= delta_t'(cfg.active.pri_inc) - delta_t'(pri_inc_seen_q);
        feed_expect_q <= EXPECT_W'(cfg.active.det_expect);
      end
      feed_product_q <= FF_PROD_W'(feed_delta_q) * $signed(FF_PROD_W'(feed_expect_q));
    end
  end

  // Trim output
  trim_t trim_q;
  acc_t integ_q;
  logic [HIST_W-1:0] shift_q;
  acc_t trim_raw;
  trim_t trim_out;

  assign trim_raw = servo_on ? acc_t'(trim_q) - acc_t'(sec_delta) : acc_t'(stat.manual_trim);
  assign trim_out = trim_t'(clamp_acc(trim_raw, limit_acc));

  // Decision at DECIDE_TICK
  //
  // The detector has evaluated the boundary and the fault unit has passed on its
  // confirmation by then, so a slot that confirms a fault never updates the loop. While the
  // vote distrusts the secondary, at the decision or at the apply tick, the trim and the
  // integrator hold, so that they do not chase a faulty crystal into the clamp.
  logic                 holdover_q;
  logic                 trusted;
  step_e                step_next;
  logic                 leave_next;
  step_e                step_q;
  logic                 leave_q;
  logic   [  AGE_W-1:0] hist_count;
  logic   [REACH_W-1:0] reach_fast;
  logic   [REACH_W-1:0] reach_slow;
  logic   [REACH_W-1:0] reach_phase;
  logic   [REACH_W-1:0] reach_pick;
  cause_e               cause_pick;
  logic   [  AGE_W-1:0] reach_q;
  cause_e               cause_q;
  logic                 clipped_q;

  assign trusted = pair_seen_q && !on_secondary_q && !failover_req;

  always_comb begin
    step_next  = STEP_KEEP;
    leave_next = 1'b0;
    if (holdover_q) begin
      leave_next = trusted;
    end else if (pair_seen_q && !trusted) begin
      step_next = STEP_ENTER;
    end
    if ((!holdover_q || leave_next) && trusted && err_valid_q && servo_on && !sec_distrusted) begin
      step_next = STEP_UPDATE;
    end
  end

  // The phase check has no window of its own and goes back as far as the slow window.
  assign reach_fast  = reach_of(slot, first_fast_slot, window_slots(fast_win_q));
  assign reach_slow  = reach_of(slot, first_slow_slot, window_slots(slow_win_q));
  assign reach_phase = reach_of(slot, first_phase_slot, window_slots(slow_win_q));

  always_comb begin
    reach_pick = REACH_W'(1);
    cause_pick = CAUSE_OTHER;
    if (fault_fast && (reach_fast > reach_pick)) begin
      reach_pick = reach_fast;
      cause_pick = CAUSE_FAST;
    end
    if (fault_slow && (reach_slow > reach_pick)) begin
      reach_pick = reach_slow;
      cause_pick = CAUSE_SLOW;
    end
    if (fault_phase && (reach_phase > reach_pick)) begin
      reach_pick = reach_phase;
      cause_pick = CAUSE_PHASE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q    <= STEP_KEEP;
      leave_q   <= 1'b0;
      reach_q   <= '0;
      cause_q   <= CAUSE_OTHER;
      clipped_q <= 1'b0;
    end else if (decide) begin
      step_q  <= step_next;
      leave_q <= leave_next;
      if (step_next == STEP_ENTER) begin
        cause_q <= cause_pick;
        if (reach_pick > REACH_W'(hist_count)) begin
          reach_q   <= hist_count;
          clipped_q <= 1'b1;
        end else begin
          reach_q   <= AGE_W'(reach_pick);
          clipped_q <= 1'b0;
        end
      end
    end
  end

  // History
  //
  // The restore takes the integrator and not the trim, which also holds the proportional
  // response to the last pair's noise.
  logic [HIST_W-1:0] hist_entry;
  logic [HIST_W-1:0] hist_estimate;
  logic [HIST_W-1:0] back_estimate;
  logic [HIST_W-1:0] back_sum;
  logic [HIST_W-1:0] sum_now;

  assign hist_entry = HIST_W'(acc_t'(trim_q)) - shift_q;
  assign hist_estimate = HIST_W'((integ_q + (acc_t'(1) <<< (GUARD_W - 1))) >>> GUARD_W) - shift_q;

  wtb_trim_hist #(
      .DEPTH(DEPTH),
      .WIDTH(HIST_W)
  ) u_hist (
      .clk          (clk),
      .rst_n        (rst_n),
      .write        (apply),
      .trim_in      (hist_entry),
      .estimate_in  (hist_estimate),
      .back         (reach_q),
      .estimate_back(back_estimate),
      .sum_back     (back_sum),
      .sum_now      (sum_now),
      .count        (hist_count)
  );

  // Datapath between DECIDE_TICK and APPLY_TICK
  //
  // Its inputs hold still from the decision to the apply tick (loads and the feed-forward
  // happen in the first ticks of the slot), so these registers run without enables and
  // have settled four ticks before they are used.
  prod_t                         p_product_q;
  prod_t                         i_product_q;
  acc_t                          p_scaled_q;
  acc_t                          i_scaled_q;
  acc_t                          pi_sum_q;
  acc_t                          integ_sum_q;
  trim_t                         update_trim_q;
  acc_t                          update_integ_q;
  logic        [     HIST_W-1:0] back_estimate_q;
  logic        [     HIST_W-1:0] back_sum_q;
  logic        [     HIST_W-1:0] back_product_q;
  logic        [     HIST_W-1:0] restore_raw_q;
  logic        [     HIST_W-1:0] excess_q;
  trim_t                         restore_trim_q;
  logic signed [HOLD_CORR_W-1:0] corr_q;
  acc_t                          pi_rounded;
  acc_t                          corr_wide;
  acc_t                          corr_limit;

  assign pi_rounded = (pi_sum_q + (acc_t'(1) <<< (GUARD_W - 1))) >>> GUARD_W;
  assign corr_wide = (-acc_t'($signed(excess_q)) + (acc_t'(1) <<< (CORR_SHIFT - 1))) >>> CORR_SHIFT;
  assign corr_limit = acc_t'({1'b0, {(HOLD_CORR_W - 1) {1'b1}}});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_product_q     <= '0;
      i_product_q     <= '0;
      p_scaled_q      <= '0;
      i_scaled_q      <= '0;
      pi_sum_q        <= '0;
      integ_sum_q     <= '0;
      update_trim_q   <= '0;
      update_integ_q  <= '0;
      back_estimate_q <= '0;
      back_sum_q      <= '0;
      back_product_q  <= '0;
      restore_raw_q   <= '0;
      excess_q        <= '0;
      restore_trim_q  <= '0;
      corr_q          <= '0;
    end else begin
      // PI step
      p_product_q     <= prod_t'($signed({1'b0, cfg.active.servo_kp})) * prod_t'(err_q);
      i_product_q     <= prod_t'($signed({1'b0, cfg.active.servo_ki})) * prod_t'(err_q);
      p_scaled_q      <= scale_gain(p_product_q, cfg.active.servo_kp_shift);
      i_scaled_q      <= scale_gain(i_product_q, cfg.active.servo_ki_shift);
      pi_sum_q        <= integ_q + p_scaled_q;
      integ_sum_q     <= integ_q + i_scaled_q;
      update_trim_q   <= trim_t'(clamp_acc(pi_rounded, limit_acc));
      update_integ_q  <= clamp_acc(integ_sum_q, limit_integ);

      // Restore and base correction
      back_estimate_q <= back_estimate;
      back_sum_q      <= back_sum;
      back_product_q  <= HIST_W'(reach_q) * back_estimate_q;
      restore_raw_q   <= back_estimate_q + shift_q;
      excess_q        <= sum_now + hist_entry - back_sum_q - back_product_q;
      restore_trim_q  <= trim_t'(clamp_acc(acc_t'($signed(restore_raw_q)), limit_acc));
      corr_q          <= HOLD_CORR_W'(clamp_acc(corr_wide, corr_limit));
    end
  end

  // Trim, integrator and accumulated shift
  logic restore;
  logic update;

  assign restore = apply && (step_q == STEP_ENTER) && servo_on && (reach_q != '0);
  assign update  = apply && (step_q == STEP_UPDATE) && servo_on && !sec_distrusted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trim_q  <= '0;
      integ_q <= '0;
      shift_q <= '0;
    end else if (!servo_on) begin
      trim_q  <= trim_out;
      integ_q <= acc_t'(trim_out) <<< GUARD_W;
    end else if (absorb) begin
      trim_q  <= trim_out;
      integ_q <= clamp_acc(integ_q - (acc_t'(sec_delta) <<< GUARD_W), limit_integ);
      shift_q <= shift_q - HIST_W'(sec_delta);
    end else if (feed_apply_q) begin
      trim_q  <= trim_t'(clamp_acc(acc_t'(trim_q) + acc_t'(feed_shift), limit_acc));
      integ_q <= clamp_acc(integ_q + (acc_t'(feed_shift) <<< GUARD_W), limit_integ);
      shift_q <= shift_q + HIST_W'(feed_shift);
    end else if (update) begin
      trim_q  <= update_trim_q;
      integ_q <= update_integ_q;
    end else if (restore) begin
      trim_q  <= restore_trim_q;
      integ_q <= acc_t'(restore_trim_q) <<< GUARD_W;
    end
  end

  // Holdover, saturation and status
  logic sat_q;
  logic updated_q;
  logic corr_valid_q;
  logic hold_valid_q;
  logic signed [HOLD_CORR_W-1:0] hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holdover_q   <= 1'b0;
      sat_q        <= 1'b0;
      updated_q    <= 1'b0;
      corr_valid_q <= 1'b0;
      hold_valid_q <= 1'b0;
      hold_q       <= '0;
    end else begin
      sat_q        <= reaches(trim_raw, limit_acc);
      corr_valid_q <= restore;
      hold_valid_q <= corr_valid_q;
      if (restore) begin
        hold_q <= corr_q;
      end
      if (apply) begin
        updated_q <= update;
        if (step_q == STEP_ENTER) begin
          holdover_q <= 1'b1;
        end else if (leave_q) begin
          holdover_q <= 1'b0;
        end
      end
    end
  end

  assign trim              = trim_out;
  assign base_corr         = BASE_CORR_W'(hold_q) <<< GUARD_W;
  assign base_corr_valid   = corr_valid_q;
  assign hold_corr         = hold_q;
  assign hold_corr_valid   = hold_valid_q;
  assign holdover          = holdover_q;
  assign sat_fault         = sat_q;
  assign stat.servo_trim   = trim_out;
  assign stat.servo_status = {1'b0, updated_q, cause_q, clipped_q, servo_on, sat_q, holdover_q};

endmodule

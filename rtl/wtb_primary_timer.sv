// Primary timer on clk_sys. The 96-bit time is kept in three 32-bit segments, each of
// which adds its part of a per-cycle delta and the registered carry of the segment
// below, so the low-ns segment lags the fraction by one cycle and the high-ns segment
// by two. The delta (increment, slew term, step) is built by a segmented adder with the
// same skew, and the output takes the segments through delay registers so it is
// coherent. Loads from the tick bundle go into the segments with the same skew.
module wtb_primary_timer
  import wtb_pkg::*;
(
    input  logic            clk_sys,
    input  logic            rst_n,
           wtb_tick_if.sink ticks,
           wtb_cfg_if.dst   cfg,
    input  op_t             op,
    // the register unit completes the operation (tick A or the first tick observed after it)
    input  logic            op_apply,
    input  logic            reload_req,
    output time_t           time_out,
    output logic            time_valid,
    output logic            slew_busy,
    output logic            slew_done,
    output logic            reload_done
);

  localparam int unsigned LAT_SHIFT = 16;
  localparam int unsigned LOAD_LEAD_SHIFT = 2;
  localparam int unsigned PROD_W = INC_W + SLEW_RATE_W;
  localparam int unsigned PROD_HI_W = PROD_W - SEG_W;
  localparam int unsigned RATE_BIT_W = $clog2(SLEW_RATE_W + 1);

  typedef logic [SEG_W-1:0] seg_t;

  // Slew step multiplier
  //
  // step = pri_inc * slew_rate >> 20, one rate bit per two cycles (low segment, then
  // high segment with the registered carry). A pass starts after reset and after every
  // cfg load, and a load during a pass restarts it.
  logic                   mult_busy_q;
  logic                   mult_phase_q;
  logic [ RATE_BIT_W-1:0] mult_count_q;
  logic [SLEW_RATE_W-1:0] mult_rate_q;
  logic [     PROD_W-1:0] mult_mcand_q;
  seg_t                   mult_acc_lo_q;
  logic [  PROD_HI_W-1:0] mult_acc_hi_q;
  logic                   mult_carry_q;
  logic                   mult_start_q;
  logic                   mult_take;
  logic [        SEG_W:0] mult_lo_sum;
  logic [  PROD_HI_W-1:0] mult_hi_sum;
  logic                   mult_last_bit;
  seg_t                   step_a_q;

  assign mult_take = mult_rate_q[0];
  assign mult_lo_sum = {1'b0, mult_acc_lo_q} + {1'b0, mult_take ? mult_mcand_q[SEG_W-1:0] : '0};
  assign mult_hi_sum   = mult_acc_hi_q + (mult_take ? mult_mcand_q[PROD_W-1:SEG_W] : '0) +
      PROD_HI_W'(mult_carry_q);
  assign mult_last_bit = mult_count_q == RATE_BIT_W'(SLEW_RATE_W - 1);

  always_ff @(posedge clk_sys) begin
    if (!rst_n) begin
      mult_start_q  <= 1'b1;
      mult_busy_q   <= 1'b0;
      mult_phase_q  <= 1'b0;
      mult_count_q  <= '0;
      mult_rate_q   <= '0;
      mult_mcand_q  <= '0;
      mult_acc_lo_q <= '0;
      mult_acc_hi_q <= '0;
      mult_carry_q  <= 1'b0;
      step_a_q      <= '0;
    end else begin
      mult_start_q <= cfg.load;
      if (mult_start_q) begin
        mult_busy_q   <= 1'b1;
        mult_phase_q  <= 1'b0;
        mult_count_q  <= '0;
        mult_rate_q   <= cfg.active.slew_rate;
        mult_mcand_q  <= PROD_W'(cfg.active.pri_inc);
        mult_acc_lo_q <= '0;
        mult_acc_hi_q <= '0;
        mult_carry_q  <= 1'b0;
      end else if (mult_busy_q && !mult_phase_q) begin
        mult_acc_lo_q <= mult_lo_sum[SEG_W-1:0];
        mult_carry_q  <= mult_lo_sum[SEG_W];
        mult_phase_q  <= 1'b1;
      end else if (mult_busy_q) begin
        mult_acc_hi_q <= mult_hi_sum;
        mult_carry_q  <= 1'b0;
        mult_phase_q  <= 1'b0;
        mult_rate_q   <= mult_rate_q >> 1;
        mult_mcand_q  <= mult_mcand_q << 1;
        mult_count_q  <= mult_count_q + 1'b1;
        if (mult_last_bit) begin
          mult_busy_q <= 1'b0;
          step_a_q    <= seg_t'({mult_hi_sum, mult_acc_lo_q} >> SLEW_RATE_SHIFT);
        end
      end
    end
  end

  // Step staging
  //
  // The slew engine decides one cycle ahead whether the next term is the last, which
  // needs the sum of the step of this cycle and of the next. The step passes two
  // registers so that this sum can itself be registered.
  seg_t step_b_q;
  seg_t step_c_q;
  seg_t step_pair_q;

  always_ff @(posedge clk_sys) begin
    if (!rst_n) begin
      step_b_q    <= '0;
      step_c_q    <= '0;
      step_pair_q <= '0;
    end else begin
      step_b_q    <= step_a_q;
      step_c_q    <= step_b_q;
      step_pair_q <= step_a_q + step_b_q;
    end
  end

  // Operation decode
  //
  // op_apply comes with the observed tick at which the register unit completes the operation,
  // which is tick A or, when clk_sys skipped A, the first tick it observes after A. Only tick A
  // carries op_apply in its bundle. The secondary time of every later tick already holds the
  // step, so a late step on a tick that also loads the primary is left out. A slew always starts.
  logic op_seen;
  logic op_late;
  logic step_start;
  logic slew_start;
  seg_t slew_mag_q;
  logic slew_neg_q;
  logic load_now;

  assign op_seen    = op_apply;
  assign op_late    = op_apply && !ticks.bundle.op_apply;
  assign step_start = op_seen && (op.kind == OP_STEP) && !op.amount[63] && !(op_late && load_now);
  assign slew_start = op_seen && (op.kind == OP_SLEW);

  // Slew amounts are within +-2^31 ns, so the magnitude fits one segment.
  always_ff @(posedge clk_sys) begin
    if (!rst_n) begin
      slew_mag_q <= '0;
      slew_neg_q <= 1'b0;
    end else begin
      slew_mag_q <= op.amount[63] ? (~op.amount[SEG_W-1:0] + 1'b1) : op.amount[SEG_W-1:0];
      slew_neg_q <= op.amount[63];
    end
  end

  // Step amount, held from the apply tick on
  logic               step_q1;
  logic               step_q2;
  logic [2*SEG_W-1:0] step_amount_q;

  always_ff @(posedge clk_sys) begin
    if (!rst_n) begin
      step_q1       <= 1'b0;
      step_q2       <= 1'b0;
      step_amount_q <= '0;
    end else begin
      step_q1 <= step_start;
      step_q2 <= step_q1;
      if (step_start) begin
        step_amount_q <= op.amount;
      end
    end
  end

  // Slew engine
  //
  // The remainder is kept in 2^-32 ns as a high and a low segment with a registered
  // borrow between them. last_q says the current term is the exact remainder.
  logic slew_run_q;
  logic slew_last_q;
  logic slew_sub_neg_q;
  seg_t rem_hi_q;
  seg_t rem_lo_q;
  logic rem_borrow_q;
  logic slew_done_q;
  logic slew_cancel;
  logic [SEG_W:0] rem_lo_diff;
  logic rem_hi_zero;

  assign slew_cancel = ticks.ref_in_reset;
  assign rem_lo_diff = {1'b0, rem_lo_q} - {1'b0, step_c_q};
  assign rem_hi_zero = rem_hi_q == seg_t'(rem_borrow_q);

  always_ff @(posedge clk_sys) begin
    if (!rst_n) begin
      slew_run_q     <= 1'b0;
      slew_last_q    <= 1'b0;
      slew_sub_neg_q <= 1'b0;
      rem_hi_q       <= '0;
      rem_lo_q       <= '0;
      rem_borrow_q   <= 1'b0;
      slew_done_q    <= 1'b0;
    end else begin
      slew_done_q <= 1'b0;
      if (slew_run_q && slew_cancel) begin
        slew_run_q  <= 1'b0;
        slew_done_q <= 1'b1;
      end else if (slew_start && !slew_cancel) begin
        slew_run_q     <= 1'b1;
        slew_last_q    <= slew_mag_q == '0;
        slew_sub_neg_q <= slew_neg_q;
        rem_hi_q       <= slew_mag_q;
        rem_lo_q       <= '0;
        rem_borrow_q   <= 1'b0;
      end else if (slew_run_q && slew_last_q) begin
        slew_run_q  <= 1'b0;
        slew_done_q <= 1'b1;
      end else if (slew_run_q) begin
        rem_lo_q     <= rem_lo_diff[SEG_W-1:0];
        rem_borrow_q <= rem_lo_diff[SEG_W];
        rem_hi_q     <= rem_hi_q - seg_t'(rem_borrow_q);
        slew_last_q  <= rem_hi_zero && (rem_lo_q <= step_pair_q);
      end
    end
  end

  assign slew_busy = slew_run_q;
  assign slew_done = slew_done_q;

  // Delta builder
  //
  // delta = pri_inc +- slew term + step, fraction first, then the low and high ns
  // segments one and two cycles later with the registered carries.
  seg_t slew_term;
  logic slew_sub;
  seg_t frac_operand;
  logic [SEG_W:0] delta_frac_sum;
  seg_t delta_frac_q;
  logic delta_frac_carry_q;
  logic [INC_NS_W-1:0] delta_inc_ns_q;
  logic delta_ext_q;

  assign slew_term = slew_last_q ? rem_lo_q : step_c_q;
  assign slew_sub = slew_run_q && slew_sub_neg_q;
  assign frac_operand = slew_run_q ? (slew_sub ? ~slew_term : slew_term) : '0;
  assign delta_frac_sum = {1'b0, cfg.active.pri_inc[FRAC_W-1:0]} + {1'b0, frac_operand} +
      (SEG_W + 1)'(slew_sub);

  always_ff @(posedge clk_sys) begin
    if (!rst_n) begin
      delta_frac_q       <= '0;
      delta_frac_carry_q <= 1'b0;
      delta_inc_ns_q     <= '0;
      delta_ext_q        <= 1'b0;
    end else begin
      delta_frac_q       <= delta_frac_sum[SEG_W-1:0];
      delta_frac_carry_q <= delta_frac_sum[SEG_W];
      delta_inc_ns_q     <= cfg.active.pri_inc[INC_W-1:FRAC_W];
      delta_ext_q        <= slew_sub;
    end
  end

  seg_t           lo_operand;
  logic [SEG_W:0] delta_lo_sum;
  seg_t           delta_lo_q;
  logic           delta_lo_carry_q;
  seg_t           delta_hi_operand_q;
  seg_t           delta_hi_q;

  assign lo_operand = step_q2 ? step_amount_q[SEG_W-1:0] : {SEG_W{delta_ext_q}};
  assign delta_lo_sum = {1'b0, SEG_W'(delta_inc_ns_q)} + {1'b0, lo_operand} +
      (SEG_W + 1)'(delta_frac_carry_q);

  always_ff @(posedge clk_sys) begin
    if (!rst_n) begin
      delta_lo_q         <= '0;
      delta_lo_carry_q   <= 1'b0;
      delta_hi_operand_q <= '0;
      delta_hi_q         <= '0;
    end else begin
      delta_lo_q         <= delta_lo_sum[SEG_W-1:0];
      delta_lo_carry_q   <= delta_lo_sum[SEG_W];
      delta_hi_operand_q <= step_q2 ? step_amount_q[2*SEG_W-1:SEG_W] : {SEG_W{delta_ext_q}};
      delta_hi_q         <= delta_hi_operand_q + seg_t'(delta_lo_carry_q);
    end
  end

  // Load value
  //
  // A load seen in cycle T reaches the fraction segment at the end of cycle T+1, and
  // that segment runs two cycles ahead of the output, so the loaded value is
  // sec_time + lat + 4 * pri_inc. The lead lat + 4 * pri_inc is built from the set in
  // force in cycle T, with the ns half one cycle behind the fraction half.
  logic           tick_seen_q;
  logic           loaded_q;
  logic           load_q1;
  logic           load_q2;
  logic           load_q3;
  logic [SEG_W:0] lead_frac_sum;
  seg_t           lead_frac_q;
  logic           lead_carry_q;
  seg_t           lead_lat_ns_q;
  seg_t           lead_inc_ns_q;
  seg_t           lead_ns_q;
  logic           reload_done_q;
  logic           valid_q;

  // The first tick after a clk_sys reset is never loaded. Its count was already waiting when
  // the bridge synchronizer left reset, so it may be seen up to a tick late, while lat stands
  // for a count caught 2 to 3 cycles after its edge.
  assign load_now = ticks.tick && tick_seen_q && ticks.bundle.valid &&
      (reload_req || (!loaded_q && !ticks.bundle.op_apply));

  assign lead_frac_sum = {1'b0, cfg.active.xc_latency[LAT_SHIFT-1:0], LAT_SHIFT'(0)} +
      {1'b0, cfg.active.pri_inc[FRAC_W-LOAD_LEAD_SHIFT-1:0], LOAD_LEAD_SHIFT'(0)};

  always_ff @(posedge clk_sys) begin
    if (!rst_n) begin
      lead_frac_q   <= '0;
      lead_carry_q  <= 1'b0;
      lead_lat_ns_q <= '0;
      lead_inc_ns_q <= '0;
      lead_ns_q     <= '0;
    end else begin
      lead_frac_q   <= lead_frac_sum[SEG_W-1:0];
      lead_carry_q  <= lead_frac_sum[SEG_W];
      lead_lat_ns_q <= SEG_W'(cfg.active.xc_latency[SEG_W-1:LAT_SHIFT]);
      lead_inc_ns_q <= SEG_W'(cfg.active.pri_inc[INC_W-1:FRAC_W-LOAD_LEAD_SHIFT]);
      lead_ns_q     <= lead_lat_ns_q + lead_inc_ns_q + seg_t'(lead_carry_q);
    end
  end

  always_ff @(posedge clk_sys) begin
    if (!rst_n) begin
      tick_seen_q   <= 1'b0;
      loaded_q      <= 1'b0;
      load_q1       <= 1'b0;
      load_q2       <= 1'b0;
      load_q3       <= 1'b0;
      reload_done_q <= 1'b0;
      valid_q       <= 1'b0;
    end else begin
      tick_seen_q   <= tick_seen_q || ticks.tick;
      load_q1       <= load_now;
      load_q2       <= load_q1;
      load_q3       <= load_q2;
      reload_done_q <= load_q3;
      if (load_now) begin
        loaded_q <= 1'b1;
        valid_q  <= 1'b0;
      end else if (load_q3 && !load_q1 && !load_q2) begin
        valid_q <= 1'b1;
      end
    end
  end

  assign time_valid  = valid_q;
  assign reload_done = reload_done_q;

  // The segments take the secondary time over three cycles, and the bridge can deliver the
  // next tick as soon as one cycle after a stale count, so the load keeps its own copy.
  time_t load_sec_q;

  always_ff @(posedge clk_sys) begin
    if (!rst_n) begin
      load_sec_q <= '0;
    end else if (load_now) begin
      load_sec_q <= ticks.bundle.sec_time;
    end
  end

  // Accumulator segments, held at zero until the first load after reset
  logic [SEG_W:0] frac_sum;
  logic [SEG_W:0] lo_sum;
  seg_t           hi_sum;
  logic [SEG_W:0] frac_load_sum;
  logic [SEG_W:0] lo_load_sum;
  seg_t           hi_load_sum;
  seg_t           frac_q;
  logic           frac_carry_q;
  seg_t           lo_q;
  logic           lo_carry_q;
  seg_t           hi_q;
  logic           load_frac_carry_q;
  logic           load_lo_carry_q;

  assign frac_sum = {1'b0, frac_q} + {1'b0, delta_frac_q};
  assign lo_sum = {1'b0, lo_q} + {1'b0, delta_lo_q} + (SEG_W + 1)'(frac_carry_q);
  assign hi_sum = hi_q + delta_hi_q + seg_t'(lo_carry_q);

  assign frac_load_sum = {1'b0, load_sec_q[SEG_W-1:0]} + {1'b0, lead_frac_q};
  assign lo_load_sum   = {1'b0, load_sec_q[2*SEG_W-1:SEG_W]} + {1'b0, lead_ns_q} +
      (SEG_W + 1)'(load_frac_carry_q);
  assign hi_load_sum = load_sec_q[3*SEG_W-1:2*SEG_W] + seg_t'(load_lo_carry_q);

  always_ff @(posedge clk_sys) begin
    if (!rst_n) begin
      frac_q            <= '0;
      frac_carry_q      <= 1'b0;
      lo_q              <= '0;
      lo_carry_q        <= 1'b0;
      hi_q              <= '0;
      load_frac_carry_q <= 1'b0;
      load_lo_carry_q   <= 1'b0;
    end else begin
      load_frac_carry_q <= frac_load_sum[SEG_W];
      load_lo_carry_q   <= lo_load_sum[SEG_W];

      if (load_q1) begin
        frac_q       <= frac_load_sum[SEG_W-1:0];
        frac_carry_q <= 1'b0;
      end else if (loaded_q) begin
        frac_q       <= frac_sum[SEG_W-1:0];
        frac_carry_q <= frac_sum[SEG_W];
      end

      if (load_q2) begin
        lo_q       <= lo_load_sum[SEG_W-1:0];
        lo_carry_q <= 1'b0;
      end else if (loaded_q) begin
        lo_q       <= lo_sum[SEG_W-1:0];
        lo_carry_q <= lo_sum[SEG_W];
      end

      if (load_q3) begin
        hi_q <= hi_load_sum;
      end else if (loaded_q) begin
        hi_q <= hi_sum;
      end
    end
  end

  // Realignment
  seg_t frac_d1_q;
  seg_t frac_d2_q;
  seg_t lo_d1_q;

  always_ff @(posedge clk_sys) begin
    if (!rst_n) begin
      frac_d1_q <= '0;
      frac_d2_q <= '0;
      lo_d1_q   <= '0;
    end else begin
      frac_d1_q <= frac_q;
      frac_d2_q <= frac_d1_q;
      lo_d1_q   <= lo_q;
    end
  end

  assign time_out = {hi_q, lo_d1_q, frac_d2_q};

endmodule

// Secondary timer on clk_ref. It counts reference ticks and computes the time of a tick
// as base + n * inc, where n counts ticks since the last rebase and inc is the nominal
// increment plus the trim. We rebase after every slot boundary and every increment
// change, so n stays small and the 12 x 40 multiply fits two pipeline stages. The
// pipeline runs four ticks ahead of the counter, so the bundle of the next tick can
// carry its own value and the one after. Steps, slews and the servo's base corrections
// are folded into the base.
module wtb_secondary_timer
  import wtb_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
           wtb_cfg_if.dst                        cfg,
    input  trim_t                                trim,
    input  logic signed        [BASE_CORR_W-1:0] base_corr,
    input  logic                                 base_corr_valid,
    input  op_t                                  op,
    input  logic                                 op_tgl,
           wtb_snap_if.sink                      snap_in,
    input  logic                                 reseed_req,
    // Distrusted secondary tracks the output at every pair without a valid gap
    input  logic                                 follow_req,
    output logic               [ RAW_TICK_W-1:0] tick_count,
    output logic                                 slot_next,
    output logic                                 snap_tick_next,
    output tick_num_t                            tick_num_next,
    output time_t                                sec_time,
    output logic                                 sec_valid,
    output tick_bundle_t                         bundle_next,
    output logic                                 op_busy,
           wtb_ref_stat_if.sec                   stat
);

  localparam int unsigned N_W = 12;
  localparam int unsigned N_HALF_W = N_W / 2;
  localparam int unsigned PART_W = INC_W + N_HALF_W;
  localparam int unsigned PROD_W = INC_W + N_W;
  localparam int unsigned LAT_SHIFT = 16;
  localparam int unsigned LEAD = 4;
  localparam int unsigned STEP_W = SEG_W;
  localparam int unsigned REM_W = 2 * SEG_W;
  localparam logic [SLOT_TICKS_LOG2-1:0] SLOT_LAST = '1;
  localparam logic [SNAP_TICKS_LOG2-1:0] SNAP_LAST = '1;

  // Tick counter
  logic [RAW_TICK_W-1:0] count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 1'b1;
    end
  end

  assign tick_count     = count_q;
  assign slot_next      = count_q[SLOT_TICKS_LOG2-1:0] == SLOT_LAST;
  assign snap_tick_next = count_q[SNAP_TICKS_LOG2-1:0] == SNAP_LAST;
  assign tick_num_next  = count_q[TICK_CNT_W-1:0] + 1'b1;

  // Increment and slew step
  inc_t                         increment;
  logic [           STEP_W-1:0] slew_step_q;
  logic [INC_W+SLEW_RATE_W-1:0] slew_product;

  assign increment = cfg.active.sec_inc + INC_W'(trim);
  assign slew_product = (INC_W + SLEW_RATE_W)'(cfg.active.sec_inc) *
      (INC_W + SLEW_RATE_W)'(cfg.active.slew_rate);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slew_step_q <= '0;
    end else begin
      slew_step_q <= STEP_W'(slew_product >> SLEW_RATE_SHIFT);
    end
  end

  // Operation request
  //
  // The toggle is compared as a level with a register that resets to 0, because the
  // register unit returns it to 0 after either reset. Kind OP_NONE is the register
  // unit's reset value and is dropped. While we see the clk_sys reset every request is
  // dropped, because the register unit no longer holds it. The bundle returns the toggle
  // seen (op_ack) either way, and clk_sys sends nothing after its reset until a bundle
  // shows the toggle of the reset, which is long after we stop seeing that reset.
  logic tgl_sync;
  logic tgl_seen_q;
  logic op_request;
  logic op_cancel;
  logic slew_cancel;
  logic op_take;
  logic step_take;
  logic slew_take;
  logic op_apply_q;

  wtb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_tgl_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (op_tgl),
      .q    (tgl_sync)
  );

  assign op_request = tgl_sync != tgl_seen_q;
  assign op_take    = op_request && (op.kind != OP_NONE) && !op_cancel;
  assign step_take  = op_take && (op.kind == OP_STEP) && !op.amount[63];
  assign slew_take  = op_take && (op.kind == OP_SLEW);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tgl_seen_q <= 1'b0;
      op_apply_q <= 1'b0;
    end else begin
      tgl_seen_q <= tgl_sync;
      op_apply_q <= op_take;
    end
  end

  // Slew
  //
  // The slew starts in the cycle that sees the request, which is the cycle in which
  // the pipeline adds up secondary(A+1).
  logic [ SEG_W-1:0] slew_mag;
  logic [ REM_W-1:0] rem_q;
  logic [ REM_W-1:0] rem_now;
  logic              slew_neg_q;
  logic              slew_neg_now;
  logic              slew_run_q;
  logic              slew_active;
  logic              slew_last;
  logic [STEP_W-1:0] slew_term;

  assign slew_mag     = op.amount[63] ? (~op.amount[SEG_W-1:0] + 1'b1) : op.amount[SEG_W-1:0];
  assign rem_now      = slew_take ? {slew_mag, SEG_W'(0)} : rem_q;
  assign slew_neg_now = slew_take ? op.amount[63] : slew_neg_q;
  assign slew_active  = slew_take || (slew_run_q && !slew_cancel);
  assign slew_last    = rem_now <= REM_W'(slew_step_q);
  assign slew_term    = slew_last ? rem_now[STEP_W-1:0] : slew_step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rem_q      <= '0;
      slew_neg_q <= 1'b0;
      slew_run_q <= 1'b0;
    end else begin
      slew_run_q <= slew_active && !slew_last;
      if (slew_active) begin
        rem_q      <= rem_now - REM_W'(slew_term);
        slew_neg_q <= slew_neg_now;
      end
    end
  end

  assign op_busy = op_apply_q || slew_run_q;

  // Operation share of the base
  time_t op_adjust;

  always_comb begin
    op_adjust = '0;
    if (step_take) begin
      op_adjust = time_t'(op.amount) << FRAC_W;
    end else if (slew_active) begin
      op_adjust = slew_neg_now ? -time_t'(slew_term) : time_t'(slew_term);
    end
  end

  // Seeding
  //
  // A pair belongs to tick j = snap.tick, and the pipeline input of this cycle is
  // tick count + LEAD, so the seed sets base = src_time - lat at tick j and
  // n = count - j + LEAD. An unseeded secondary seeds from the first pair. A reseed
  // request comes with the pair that says clk_ref was lost, and we reseed from the first
  // pair, from that one on, whose source is valid and not stale. A stale source still lags
  // by a clk_sys stall that its pending load will win back. While the reseed waits we
  // count on with valid bundles for the interpolator and that load, but hide our value
  // from the cross-check, which would take the clk_ref stall for an offset. The values
  // already in the pipeline at a reseed belong to the old seed and are dropped.
  //
  // A follow request loads the base and n the same way but keeps valid and any slew, so
  // the old-base values still in the pipeline go out for up to three ticks. A running
  // slew goes on from its remainder. The output time of the pair already holds the
  // primary's slew up to the pair's tick, and we lose only the secondary's slew steps of
  // the few ticks between that tick and the load, which the next pair restores once the
  // slew is over. We skip a follow whose pair has no usable source.
  //
  // A step or a base correction taken in cycle c lands on secondary(c + 3), and the source
  // time of a pair for one of the next two ticks may not hold it yet. So a seed, a reseed
  // and a follow take a pair only if its tick is at least three ticks later than the
  // landing tick of the newest step or correction, that is if the cycles since that one was
  // taken exceed the pair's age plus LEAD. A skipped pair leaves a reseed due. One taken in
  // the cycle of the load is added to the new base. The age saturates above any pair age
  // plus LEAD.
  logic                   seeded_q;
  logic                   reseed_due_q;
  logic                   reseed_due;
  logic                   reseed_now;
  logic                   src_fresh;
  logic                   seed_now;
  logic                   follow_now;
  logic                   base_load;
  logic                   src_usable;
  logic                   jump_fresh;
  logic  [  TICK_CNT_W:0] jump_age_q;
  logic  [       N_W-1:0] seed_n;
  time_t                  seed_base;
  time_t                  latency;
  logic  [TICK_CNT_W-1:0] seed_age;

  assign latency = time_t'(cfg.active.xc_latency) << LAT_SHIFT;
  assign src_fresh = snap_in.snap.src_valid && !snap_in.snap.src_stale;
  assign reseed_due = reseed_req || reseed_due_q;
  assign seed_now = snap_in.snap_valid && !jump_fresh && (!seeded_q || (reseed_due && src_fresh));
  assign reseed_now = seed_now && seeded_q;
  assign seed_age = count_q[TICK_CNT_W-1:0] - snap_in.snap.tick;
  assign seed_n = N_W'(seed_age) + N_W'(LEAD);

  assign src_usable = snap_in.snap.src_valid && (snap_in.snap.src_time >= latency);
  assign jump_fresh = jump_age_q <= ({1'b0, seed_age} + (TICK_CNT_W + 1)'(LEAD));
  assign follow_now = snap_in.snap_valid && follow_req && seeded_q && !reseed_due &&
      src_usable && !snap_in.snap.src_stale && !jump_fresh;
  assign base_load = seed_now || follow_now;

  // A pair without a valid source (both domains just reset) starts the timebase at zero,
  // and a source younger than the latency is clamped at zero rather than wrapping.
  always_comb begin
    if (!src_usable) begin
      seed_base = '0;
    end else begin
      seed_base = snap_in.snap.src_time - latency;
    end
  end
  assign op_cancel   = snap_in.sys_in_reset;
  assign slew_cancel = reseed_req || seed_now || snap_in.sys_in_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seeded_q     <= 1'b0;
      reseed_due_q <= 1'b0;
    end else begin
      seeded_q     <= seeded_q || seed_now;
      reseed_due_q <= reseed_due && !seed_now;
    end
  end

  // Stage 0: n and increment of tick count + LEAD
  logic [N_W-1:0] n_q;
  inc_t           inc_q;
  logic           rebase;
  logic           slot_in_stage1;
  logic [N_W-1:0] n_next;

  assign slot_in_stage1 = count_q[SLOT_TICKS_LOG2-1:0] ==
      SLOT_TICKS_LOG2'((1 << SLOT_TICKS_LOG2) - (LEAD - 1));
  assign rebase = slot_in_stage1 || (increment != inc_q);

  always_comb begin
    if (base_load) begin
      n_next = seed_n;
    end else if (rebase) begin
      n_next = N_W'(1);
    end else begin
      n_next = n_q + 1'b1;
    end
  end

  // Stage 1: partial products
  logic [PART_W-1:0] part_lo_q;
  logic [PART_W-1:0] part_hi_q;
  logic              valid1_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      n_q       <= '0;
      inc_q     <= '0;
      part_lo_q <= '0;
      part_hi_q <= '0;
      valid1_q  <= 1'b0;
    end else begin
      n_q       <= n_next;
      inc_q     <= increment;
      part_lo_q <= PART_W'(n_next[N_HALF_W-1:0]) * PART_W'(increment);
      part_hi_q <= PART_W'(n_next[N_W-1:N_HALF_W]) * PART_W'(increment);
      valid1_q  <= seed_now || seeded_q;
    end
  end

  // Stage 2: base plus product
  time_t              base_q;
  time_t              base_adjusted;
  time_t              result;
  logic  [PROD_W-1:0] product;
  time_t              time2_q;
  time_t              time1_q;
  time_t              time0_q;
  logic               valid2_q;
  logic               valid1_out_q;
  logic               valid0_q;

  // Base correction
  //
  // The correction enters with the value of tick count + 3, like a step, and the servo sends
  // its hold_corr in the bundle of tick count + 2. We drop it while that bundle cannot be valid
  // (unseeded, and in the seed cycle and the one after), because the failover would never
  // see the matching hold_corr.
  logic               corr_take;
  time_t              corr_adjust;
  time_t              adjust;

  assign corr_take     = base_corr_valid && valid2_q;
  assign corr_adjust   = corr_take ? time_t'(base_corr) : '0;
  assign adjust        = op_adjust + corr_adjust;

  assign product       = PROD_W'(part_lo_q) + (PROD_W'(part_hi_q) << N_HALF_W);
  assign base_adjusted = base_q + adjust;
  assign result        = base_adjusted + time_t'(product);

  // Parity of the corrections taken. The bundle that carries hold_corr_valid is the first to
  // show the new parity, so clk_sys can tell a correction whose tick it skipped.
  logic hold_gen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_gen_q <= 1'b0;
    end else begin
      hold_gen_q <= hold_gen_q ^ corr_take;
    end
  end

  // Cycles since the newest step or correction was taken, saturating
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jump_age_q <= '1;
    end else if (step_take || corr_take) begin
      jump_age_q <= '0;
    end else if (jump_age_q != '1) begin
      jump_age_q <= jump_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_q       <= '0;
      time2_q      <= '0;
      time1_q      <= '0;
      time0_q      <= '0;
      valid2_q     <= 1'b0;
      valid1_out_q <= 1'b0;
      valid0_q     <= 1'b0;
    end else begin
      if (base_load) begin
        base_q <= seed_base + adjust;
      end else if (rebase) begin
        base_q <= result;
      end else begin
        base_q <= base_adjusted;
      end
      time2_q      <= result;
      time1_q      <= time2_q;
      time0_q      <= time1_q;
      valid2_q     <= valid1_q && !reseed_now;
      valid1_out_q <= valid2_q && !reseed_now;
      valid0_q     <= valid1_out_q && !reseed_now;
    end
  end

  assign sec_time      = time0_q;
  assign sec_valid     = valid0_q && !reseed_due_q;
  assign stat.sec_time = time0_q;

  // Bundle fields of the next tick, the other units fill in the rest
  always_comb begin
    bundle_next          = '0;
    bundle_next.valid    = valid1_out_q && valid2_q;
    bundle_next.slot     = slot_next;
    bundle_next.op_apply = op_apply_q;
    bundle_next.op_ack   = tgl_seen_q;
    bundle_next.hold_gen = hold_gen_q;
    bundle_next.sec_time = time1_q;
    bundle_next.sec_next = time2_q;
  end

endmodule

// Deviation detector, clk_ref part
// We take the sys cycle count of every slot-boundary snapshot and compare the count per slot of
// 1,024 ticks with an expected count whose fraction carries from slot to slot. The running sum of
// slot deviations goes into a 64-entry history, so a window is the difference of two sums, and a
// leaky sum gives the phase. Every slot is evaluated at a fixed tick after its boundary, with or
// without a snapshot, so the history stays aligned with the slots. The activity code gives the
// lost clk_sys check.
module wtb_detector
  import wtb_pkg::*;
#(
    parameter int unsigned TICK_LOW_W = SLOT_TICKS_LOG2 + SLOT_IDX_W
) (
    input  logic                                clk,
    input  logic                                rst_n,
           wtb_cfg_if.dst                       cfg,
           wtb_snap_if.sink                     snap,
    input  logic               [TICK_LOW_W-1:0] tick_count,
    // the active set was reloaded after a clk_ref reset or stall
    input  logic                                set_reload,
           wtb_ref_stat_if.det                  stat,
    output logic                                fault_fast,
    output logic                                fault_slow,
    output logic                                fault_phase,
    output logic                                lost_sys,
    output logic                                sys_reset,
    output logic                                sys_reload,
    output logic                                eval,
    // the slot of the last evaluation was counted, from one cycle after its start
    output logic                                counted,
    output logic               [SLOT_IDX_W-1:0] first_fast_slot,
    output logic               [SLOT_IDX_W-1:0] first_slow_slot,
    output logic               [SLOT_IDX_W-1:0] first_phase_slot,
    input  logic                                inj_valid,
    output logic                                inj_ready,
    input  logic               [           1:0] inj_check,
    input  logic                                inj_above,
    input  logic                                inj_negative,
    output logic                                inj_done,
    output logic                                inj_over,
    output logic                                inj_under,
    output logic                                inj_off_zero
);

  // Timing within a slot and episode handling
  localparam logic [SLOT_TICKS_LOG2-1:0] EVAL_TICK = SLOT_TICKS_LOG2'(12);
  localparam logic [SLOT_TICKS_LOG2-1:0] SLOT_LAST = '1;
  localparam int unsigned SETTLE_W = 2;
  localparam logic [SETTLE_W-1:0] SETTLE_SLOTS = SETTLE_W'(2);
  localparam int unsigned HOLD_W = 3;
  localparam logic [HOLD_W-1:0] ACTIVITY_HOLD = HOLD_W'(4);
  localparam int unsigned RELOAD_W = 3;
  localparam logic [RELOAD_W-1:0] RELOAD_TICKS = RELOAD_W'(4);

  // Arithmetic formats
  localparam int unsigned EXPECT_FRAC_W = 16;
  localparam int unsigned EXPECT_W = 17;
  localparam int unsigned SLOT_DIFF_W = SYS_CNT_W + 2;
  localparam logic signed [SLOT_DIFF_W-1:0] DEV_LIMIT = SLOT_DIFF_W'((1 << 24) - 1);
  localparam int unsigned PHASE_FRAC_W = 8;
  localparam int unsigned PHASE_W = DEV_W + PHASE_FRAC_W;
  localparam logic signed [PHASE_W:0] PHASE_MAX = {2'b00, {(PHASE_W - 1) {1'b1}}};
  localparam logic signed [PHASE_W:0] PHASE_MIN = {2'b11, {(PHASE_W - 1) {1'b0}}};
  localparam int unsigned HIST_IDX_W = $clog2(HIST_DEPTH);
  localparam int unsigned HIST_CNT_W = HIST_IDX_W + 1;
  localparam int unsigned SHIFT_W = 3;
  localparam logic [SHIFT_W-1:0] SHIFT_MAX = SHIFT_W'(WIN_LOG2_MAX - WIN_LOG2_MIN);

  // Self-test check select
  localparam logic [1:0] CHECK_FAST = 2'd0;
  localparam logic [1:0] CHECK_SLOW = 2'd1;
  localparam logic [1:0] CHECK_PHASE = 2'd2;

  // Configuration of one evaluation
  typedef struct packed {
    logic [31:0]        expect_count;
    logic [SHIFT_W-1:0] fast_shift;
    logic [SHIFT_W-1:0] slow_shift;
    logic [THR_W-1:0]   fast_on;
    logic [THR_W-1:0]   fast_off;
    logic [THR_W-1:0]   slow_on;
    logic [THR_W-1:0]   slow_off;
    logic [THR_W-1:0]   phase_on;
    logic [THR_W-1:0]   phase_off;
    logic [15:0]        phase_leak;
    logic [NOFM_W-1:0]  fast_n;
    logic [NOFM_W-1:0]  fast_m;
    logic [NOFM_W-1:0]  slow_n;
    logic [NOFM_W-1:0]  slow_m;
    logic [NOFM_W-1:0]  phase_n;
    logic [NOFM_W-1:0]  phase_m;
  } eval_set_t;

  // Window exponent W to the history distance 2^(W-10) in slots, as a shift. The arms
  // assign and the function returns once, because the line coverage does not count an
  // arm that returns.
  function automatic logic [SHIFT_W-1:0] window_shift(logic [7:0] win_log2);
    logic [SHIFT_W-1:0] shift;
    if (win_log2 <= 8'(WIN_LOG2_MIN)) shift = '0;
    else if (win_log2 >= 8'(WIN_LOG2_MAX)) shift = SHIFT_MAX;
    else shift = SHIFT_W'(win_log2 - 8'(WIN_LOG2_MIN));
    return shift;
  endfunction

  localparam cfg_t CFG_RESET = cfg_reset();
  localparam eval_set_t EVAL_SET_RESET = '{
      expect_count: CFG_RESET.det_expect,
      fast_shift: window_shift(8'(CFG_RESET.det_fast_win)),
      slow_shift: window_shift(8'(CFG_RESET.det_slow_win)),
      fast_on: CFG_RESET.det_fast_on,
      fast_off: CFG_RESET.det_fast_off,
      slow_on: CFG_RESET.det_slow_on,
      slow_off: CFG_RESET.det_slow_off,
      phase_on: CFG_RESET.det_phase_on,
      phase_off: CFG_RESET.det_phase_off,
      phase_leak: CFG_RESET.det_phase_leak,
      fast_n: CFG_RESET.det_fast_n,
      fast_m: CFG_RESET.det_fast_m,
      slow_n: CFG_RESET.det_slow_n,
      slow_m: CFG_RESET.det_slow_m,
      phase_n: CFG_RESET.det_phase_n,
      phase_m: CFG_RESET.det_phase_m
  };

  // Slot position
  logic [SLOT_TICKS_LOG2-1:0] tick_in_slot;
  logic [     SLOT_IDX_W-1:0] slot_of_tick;
  logic                       slot_edge;
  logic                       eval_start;
  logic                       boundary_window;

  assign tick_in_slot    = tick_count[SLOT_TICKS_LOG2-1:0];
  assign slot_of_tick    = tick_count[TICK_LOW_W-1:SLOT_TICKS_LOG2];
  assign slot_edge       = tick_in_slot == SLOT_LAST;
  assign eval_start      = tick_in_slot == EVAL_TICK;
  assign boundary_window = (tick_in_slot != '0) && (tick_in_slot < EVAL_TICK);

  // Set of the slot that ends at the next boundary, taken before a load at that boundary. A reload
  // after a clk_ref reset or stall replaces it at once, because the set it replaces is stale.
  eval_set_t set_active;
  eval_set_t set_q;

  always_comb begin
    set_active.expect_count = cfg.active.det_expect;
    set_active.fast_shift   = window_shift(8'(cfg.active.det_fast_win));
    set_active.slow_shift   = window_shift(8'(cfg.active.det_slow_win));
    set_active.fast_on      = cfg.active.det_fast_on;
    set_active.fast_off     = cfg.active.det_fast_off;
    set_active.slow_on      = cfg.active.det_slow_on;
    set_active.slow_off     = cfg.active.det_slow_off;
    set_active.phase_on     = cfg.active.det_phase_on;
    set_active.phase_off    = cfg.active.det_phase_off;
    set_active.phase_leak   = cfg.active.det_phase_leak;
    set_active.fast_n       = cfg.active.det_fast_n;
    set_active.fast_m       = cfg.active.det_fast_m;
    set_active.slow_n       = cfg.active.det_slow_n;
    set_active.slow_m       = cfg.active.det_slow_m;
    set_active.phase_n      = cfg.active.det_phase_n;
    set_active.phase_m      = cfg.active.det_phase_m;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_q <= EVAL_SET_RESET;
    end else if (slot_edge || set_reload) begin
      set_q <= set_active;
    end
  end

  // Lost clk_sys and sys reset
  logic [ACT_CODE_W-1:0] act_prev_q;
  logic [    HOLD_W-1:0] hold_q;
  logic                  lost_sys_q;
  logic                  lost_long_q;
  logic                  sys_reset_q;
  logic [  RELOAD_W-1:0] reload_q;
  logic                  activity_masked;
  logic                  activity_still;

  assign activity_masked = snap.sys_in_reset || (hold_q != '0);
  // A comparison across a declared clk_ref gap counts as a move, because clk_sys ran for
  // LOST_REF cycles in that gap. It also ends an episode with its reload.
  assign activity_still  = (snap.act_code == act_prev_q) && !snap.ref_gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_prev_q  <= '0;
      hold_q      <= ACTIVITY_HOLD;
      lost_sys_q  <= 1'b0;
      lost_long_q <= 1'b0;
      sys_reset_q <= 1'b0;
      reload_q    <= '0;
    end else begin
      act_prev_q  <= snap.act_code;
      sys_reset_q <= snap.sys_in_reset;

      // The activity code restarts a few cycles after the reset level falls
      if (snap.sys_in_reset) begin
        hold_q <= ACTIVITY_HOLD;
      end else if (hold_q != '0) begin
        hold_q <= hold_q - HOLD_W'(1);
      end

      lost_sys_q <= !activity_masked && activity_still;

      // Only an episode of two or more still samples asks clk_sys to reload the primary
      if (!lost_sys_q) begin
        lost_long_q <= 1'b0;
      end else if (!activity_masked && activity_still) begin
        lost_long_q <= 1'b1;
      end

      if (lost_long_q && lost_sys_q && !activity_masked && !activity_still) begin
        reload_q <= RELOAD_TICKS;
      end else if (reload_q != '0) begin
        reload_q <= reload_q - RELOAD_W'(1);
      end
    end
  end

  // Slot boundary counts and slot validity
  logic                 snap_boundary;
  logic                 episode_event;
  logic [SYS_CNT_W-1:0] boundary_count_q;
  logic                 boundary_seen_q;
  logic [SYS_CNT_W-1:0] base_count_q;
  logic                 base_valid_q;
  logic                 episode_q;
  logic [ SETTLE_W-1:0] settle_q;
  logic                 slot_event;
  logic                 slot_counted;

  assign snap_boundary = snap.snap_valid && (snap.snap.tick == '0) && boundary_window;
  assign episode_event = lost_sys_q || snap.sys_in_reset || (hold_q != '0) ||
      (snap.snap_valid && snap.snap.span);
  assign slot_event = episode_q || episode_event || !boundary_seen_q;
  assign slot_counted = boundary_seen_q && base_valid_q && !slot_event && (settle_q == '0);

  // A reset counts as an episode, so the partial slot and the two after it are ignored
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      boundary_count_q <= '0;
      boundary_seen_q  <= 1'b0;
      base_count_q     <= '0;
      base_valid_q     <= 1'b0;
      episode_q        <= 1'b1;
      settle_q         <= '0;
    end else if (eval_start) begin
      base_count_q    <= boundary_count_q;
      base_valid_q    <= boundary_seen_q;
      boundary_seen_q <= 1'b0;
      episode_q       <= 1'b0;
      if (slot_event) begin
        settle_q <= SETTLE_SLOTS;
      end else if (settle_q != '0) begin
        settle_q <= settle_q - SETTLE_W'(1);
      end
    end else begin
      episode_q <= episode_q || episode_event;
      if (snap_boundary) begin
        boundary_count_q <= snap.snap.sys_count;
        boundary_seen_q  <= 1'b1;
      end
    end
  end

  // Expected count with the fraction carried
  logic [         EXPECT_FRAC_W-1:0] expect_frac_q;
  logic [EXPECT_FRAC_W+EXPECT_W-1:0] expect_sum;
  logic [              EXPECT_W-1:0] expected;

  assign expect_sum = {{EXPECT_W{1'b0}}, expect_frac_q} + (EXPECT_FRAC_W + EXPECT_W)'(set_q.expect_count);
  assign expected = expect_sum[EXPECT_FRAC_W+:EXPECT_W];

  // Slot deviation, clamped
  logic        [  SYS_CNT_W-1:0] measured;
  logic signed [SLOT_DIFF_W-1:0] deviation_raw;
  logic        [      DEV_W-1:0] deviation_clamped;

  assign measured = boundary_count_q - base_count_q;
  assign deviation_raw = $signed({2'b00, measured}) - $signed((SLOT_DIFF_W)'(expected));

  always_comb begin
    if (deviation_raw > DEV_LIMIT) begin
      deviation_clamped = DEV_W'(DEV_LIMIT);
    end else if (deviation_raw < -DEV_LIMIT) begin
      deviation_clamped = DEV_W'(-DEV_LIMIT);
    end else begin
      deviation_clamped = DEV_W'(deviation_raw);
    end
  end

  // Stage 1: slot deviation
  logic                  stage1_q;
  logic [     DEV_W-1:0] slot_dev_q;
  logic                  slot_counted_q;
  logic [SLOT_IDX_W-1:0] slot_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_frac_q  <= '0;
      stage1_q       <= 1'b0;
      slot_dev_q     <= '0;
      slot_counted_q <= 1'b0;
      slot_index_q   <= '0;
    end else begin
      stage1_q <= eval_start;
      if (eval_start) begin
        expect_frac_q  <= expect_sum[EXPECT_FRAC_W-1:0];
        slot_dev_q     <= slot_counted ? deviation_clamped : '0;
        slot_counted_q <= slot_counted;
        slot_index_q   <= slot_of_tick;
      end
    end
  end

  // Stage 1 to 2: running sum, leaky phase and history reads
  logic        [     DEV_W-1:0]                 run_sum_q;
  logic signed [   PHASE_W-1:0]                 phase_q;
  logic signed [     PHASE_W:0]                 phase_sum;
  logic signed [     PHASE_W:0]                 phase_sat;
  logic signed [     PHASE_W:0]                 leak;
  logic signed [   PHASE_W-1:0]                 phase_next;
  logic        [HIST_IDX_W-1:0]                 write_index_q;
  logic        [HIST_CNT_W-1:0]                 fill_q;
  logic        [HIST_CNT_W-1:0]                 fast_slots;
  logic        [HIST_CNT_W-1:0]                 slow_slots;
  logic        [           1:0][HIST_IDX_W-1:0] read_index;
  logic        [           1:0][     DEV_W-1:0] read_data;
  logic                                         stage2_q;

  assign phase_sum = $signed(
      {phase_q[PHASE_W-1], phase_q}
  ) + $signed(
      {slot_dev_q[DEV_W-1], slot_dev_q, {PHASE_FRAC_W{1'b0}}}
  );
  assign leak = $signed({{(PHASE_W + 1 - 16) {1'b0}}, set_q.phase_leak});

  always_comb begin
    if (phase_sum > PHASE_MAX) begin
      phase_sat = PHASE_MAX;
    end else if (phase_sum < PHASE_MIN) begin
      phase_sat = PHASE_MIN;
    end else begin
      phase_sat = phase_sum;
    end
  end

  always_comb begin
    if (phase_sat > leak) begin
      phase_next = PHASE_W'(phase_sat - leak);
    end else if (phase_sat < -leak) begin
      phase_next = PHASE_W'(phase_sat + leak);
    end else begin
      phase_next = '0;
    end
  end

  assign fast_slots    = HIST_CNT_W'(1) << set_q.fast_shift;
  assign slow_slots    = HIST_CNT_W'(1) << set_q.slow_shift;
  assign read_index[0] = write_index_q - HIST_IDX_W'(fast_slots);
  assign read_index[1] = write_index_q - HIST_IDX_W'(slow_slots);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_sum_q <= '0;
      phase_q   <= '0;
      stage2_q  <= 1'b0;
    end else begin
      stage2_q <= stage1_q;
      if (stage1_q) begin
        run_sum_q <= run_sum_q + slot_dev_q;
        phase_q   <= phase_next;
      end
    end
  end

  // The entry 64 slots back is the one written in stage 2, so both reads come first
  wtb_regfile #(
      .DEPTH     (HIST_DEPTH),
      .WIDTH     (DEV_W),
      .READ_PORTS(2),
      .READ_REG  (1'b1),
      .RESET     (1'b0)
  ) u_history (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (stage2_q),
      .waddr(write_index_q),
      .wdata(run_sum_q),
      .raddr(read_index),
      .rdata(read_data)
  );

  // Stage 2: window values, entries older than the last reset count as zero
  logic [DEV_W-1:0] fast_older;
  logic [DEV_W-1:0] slow_older;
  logic [DEV_W-1:0] fast_value_q;
  logic [DEV_W-1:0] slow_value_q;
  logic             stage3_q;

  assign fast_older = (fill_q >= fast_slots) ? read_data[0] : '0;
  assign slow_older = (fill_q >= slow_slots) ? read_data[1] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index_q <= '0;
      fill_q        <= '0;
      fast_value_q  <= '0;
      slow_value_q  <= '0;
      stage3_q      <= 1'b0;
    end else begin
      stage3_q <= stage2_q;
      if (stage2_q) begin
        write_index_q <= write_index_q + HIST_IDX_W'(1);
        if (fill_q != HIST_CNT_W'(HIST_DEPTH)) begin
          fill_q <= fill_q + HIST_CNT_W'(1);
        end
        fast_value_q <= run_sum_q - fast_older;
        slow_value_q <= run_sum_q - slow_older;
      end
    end
  end

  // Self-test value from the thresholds the check compares against in this cycle
  logic [THR_W-1:0] inj_on;
  logic [THR_W-1:0] inj_off;
  logic [DEV_W-1:0] inj_magnitude;
  logic [DEV_W-1:0] inj_value;

  always_comb begin
    unique case (inj_check)
      CHECK_SLOW: begin
        inj_on  = set_q.slow_on;
        inj_off = set_q.slow_off;
      end
      CHECK_PHASE: begin
        inj_on  = set_q.phase_on;
        inj_off = set_q.phase_off;
      end
      default: begin
        inj_on  = set_q.fast_on;
        inj_off = set_q.fast_off;
      end
    endcase
  end

  always_comb begin
    if (inj_above) begin
      inj_magnitude = DEV_W'(inj_on) + DEV_W'(1);
    end else if (inj_off != '0) begin
      inj_magnitude = DEV_W'(inj_off) - DEV_W'(1);
    end else begin
      inj_magnitude = '0;
    end
  end

  assign inj_value = inj_negative ? -inj_magnitude : inj_magnitude;

  // Stage 3: compares, shared with self-test injection
  logic [     DEV_W-1:0] phase_value;
  logic                  inject;
  logic [           2:0] cmp_valid;
  logic [           2:0] cmp_fault;
  logic [           2:0] st_done;
  logic [           2:0] st_over;
  logic [           2:0] st_under;
  logic [SLOT_IDX_W-1:0] first_slot  [3];
  logic [     DEV_W-1:0] cmp_value   [3];

  assign phase_value  = DEV_W'(phase_q >>> PHASE_FRAC_W);
  assign inj_ready    = !stage3_q;
  assign inject       = inj_valid && !stage3_q;

  assign cmp_valid[0] = stage3_q || (inject && (inj_check == CHECK_FAST));
  assign cmp_valid[1] = stage3_q || (inject && (inj_check == CHECK_SLOW));
  assign cmp_valid[2] = stage3_q || (inject && (inj_check == CHECK_PHASE));
  assign cmp_value[0] = stage3_q ? fast_value_q : inj_value;
  assign cmp_value[1] = stage3_q ? slow_value_q : inj_value;
  assign cmp_value[2] = stage3_q ? phase_value : inj_value;

  wtb_det_check u_fast (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmp_valid     (cmp_valid[0]),
      .cmp_selftest  (!stage3_q),
      .cmp_value     (cmp_value[0]),
      .thr_on        (set_q.fast_on),
      .thr_off       (set_q.fast_off),
      .confirm_n     (set_q.fast_n),
      .confirm_m     (set_q.fast_m),
      .slot_index    (slot_index_q),
      .fault         (cmp_fault[0]),
      .first_slot    (first_slot[0]),
      .selftest_done (st_done[0]),
      .selftest_over (st_over[0]),
      .selftest_under(st_under[0])
  );

  wtb_det_check u_slow (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmp_valid     (cmp_valid[1]),
      .cmp_selftest  (!stage3_q),
      .cmp_value     (cmp_value[1]),
      .thr_on        (set_q.slow_on),
      .thr_off       (set_q.slow_off),
      .confirm_n     (set_q.slow_n),
      .confirm_m     (set_q.slow_m),
      .slot_index    (slot_index_q),
      .fault         (cmp_fault[1]),
      .first_slot    (first_slot[1]),
      .selftest_done (st_done[1]),
      .selftest_over (st_over[1]),
      .selftest_under(st_under[1])
  );

  wtb_det_check u_phase (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmp_valid     (cmp_valid[2]),
      .cmp_selftest  (!stage3_q),
      .cmp_value     (cmp_value[2]),
      .thr_on        (set_q.phase_on),
      .thr_off       (set_q.phase_off),
      .confirm_n     (set_q.phase_n),
      .confirm_m     (set_q.phase_m),
      .slot_index    (slot_index_q),
      .fault         (cmp_fault[2]),
      .first_slot    (first_slot[2]),
      .selftest_done (st_done[2]),
      .selftest_over (st_over[2]),
      .selftest_under(st_under[2])
  );

  // Zero OFF of the answered injection, where no value is calm
  logic inj_off_zero_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inj_off_zero_q <= 1'b0;
    end else begin
      inj_off_zero_q <= inj_off == '0;
    end
  end

  assign inj_off_zero = inj_off_zero_q;

  // Evaluation pulse and self-test result; a select of 3 reaches no check and reads as zero
  logic eval_q;
  logic inj_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eval_q     <= 1'b0;
      inj_done_q <= 1'b0;
    end else begin
      eval_q     <= stage3_q;
      inj_done_q <= inject;
    end
  end

  assign inj_done = inj_done_q;
  assign inj_over = |(st_done & st_over);
  assign inj_under = |(st_done & st_under);

  // Outputs
  assign fault_fast = cmp_fault[0];
  assign fault_slow = cmp_fault[1];
  assign fault_phase = cmp_fault[2];
  assign lost_sys = lost_sys_q;
  assign sys_reset = sys_reset_q;
  assign sys_reload = reload_q != '0;
  assign eval = eval_q;
  assign counted = slot_counted_q;
  assign first_fast_slot = first_slot[0];
  assign first_slow_slot = first_slot[1];
  assign first_phase_slot = first_slot[2];

  assign stat.det_status = {
    sys_reload,
    fill_q == HIST_CNT_W'(HIST_DEPTH),
    slot_counted_q,
    sys_reset_q,
    lost_sys_q,
    cmp_fault[2],
    cmp_fault[1],
    cmp_fault[0]
  };
  assign stat.det_fast_val = fast_value_q;
  assign stat.det_slow_val = slow_value_q;
  assign stat.det_phase_val = phase_value;
  assign stat.det_slot_dev = slot_dev_q;

endmodule

// Network checks, clk_ref
// At every slot boundary we take the network time sample of the boundary tick and form two slot
// deviations in whole ns from clock counts: NR, the network time elapsed minus 1,024 nominal
// secondary increments, and PN, the slot's sys cycle count times the primary increment minus the
// network time elapsed. Each series then runs the detector's fast, slow and phase checks on its own
// thresholds. The evaluation runs in the same cycles as the detector's, so the vote sees the
// values and confirmations of a slot together with the detector's fault levels of that slot.
module wtb_net_check
  import wtb_pkg::*;
#(
    parameter int unsigned TICK_LOW_W = SLOT_TICKS_LOG2 + SLOT_IDX_W
) (
    input  logic                                clk,
    input  logic                                rst_n,
           wtb_cfg_if.dst                       cfg,
           wtb_snap_if.sink                     snap,
           wtb_net_if.sink                      net,
    input  logic               [TICK_LOW_W-1:0] tick_count,
    // the detector counted the slot it evaluates, one cycle after its evaluation starts
    input  logic                                det_counted,
    // the active set was reloaded after a clk_ref reset or stall
    input  logic                                set_reload,
           wtb_vote_if.check                    vote,
           wtb_ref_stat_if.net                  stat,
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

  localparam logic [SLOT_TICKS_LOG2-1:0] EVAL_TICK = SLOT_TICKS_LOG2'(12);
  localparam logic [SLOT_TICKS_LOG2-1:0] SLOT_LAST = '1;
  localparam int unsigned SHIFT_W = 3;
  localparam int unsigned HALF_W = SYS_CNT_W / 2;
  localparam int unsigned PART_W = HALF_W + INC_W;
  localparam int unsigned PROD_W = SYS_CNT_W + INC_W + 1;
  localparam int unsigned SLOT_NS_W = INC_W + SLOT_TICKS_LOG2 + 1;
  localparam int unsigned ELAPSED_W = 34;
  localparam int unsigned RAW_W = PROD_W - FRAC_W + 2;
  localparam logic signed [RAW_W-1:0] DEV_LIMIT = RAW_W'((1 << 24) - 1);
  localparam logic signed [NET_DEV_W-1:0] DEV_HIGH = NET_DEV_W'((1 << 24) - 1);

  typedef struct packed {
    inc_t                                pri_inc;
    inc_t                                sec_inc;
    logic [NET_LAT_W-1:0]                latency;
    logic [SHIFT_W-1:0]                  fast_shift;
    logic [SHIFT_W-1:0]                  slow_shift;
    logic [15:0]                         phase_leak;
    logic [NET_KINDS-1:0][NET_THR_W-1:0] thr_on;
    logic [NET_KINDS-1:0][NET_THR_W-1:0] thr_off;
    logic [NET_KINDS-1:0][NOFM_W-1:0]    confirm_n;
    logic [NET_KINDS-1:0][NOFM_W-1:0]    confirm_m;
  } net_set_t;

  function automatic logic [SHIFT_W-1:0] window_shift(logic [WIN_W-1:0] win_log2);
    logic [WIN_W-1:0] bounded;
    bounded = (win_log2 < WIN_W'(WIN_LOG2_MIN)) ? WIN_W'(WIN_LOG2_MIN) :
        (win_log2 > WIN_W'(WIN_LOG2_MAX)) ? WIN_W'(WIN_LOG2_MAX) : win_log2;
    return SHIFT_W'(bounded - WIN_W'(WIN_LOG2_MIN));
  endfunction

  // Only the increments, windows and network fields of the set are taken
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic net_set_t net_set_of(cfg_t c);
    net_set_t s;
    s.pri_inc               = c.pri_inc;
    s.sec_inc               = c.sec_inc;
    s.latency               = c.net_latency;
    s.fast_shift            = window_shift(c.det_fast_win);
    s.slow_shift            = window_shift(c.det_slow_win);
    s.phase_leak            = c.net_phase_leak;
    s.thr_on[KIND_FAST]     = c.net_fast_on;
    s.thr_on[KIND_SLOW]     = c.net_slow_on;
    s.thr_on[KIND_PHASE]    = c.net_phase_on;
    s.thr_off[KIND_FAST]    = c.net_fast_off;
    s.thr_off[KIND_SLOW]    = c.net_slow_off;
    s.thr_off[KIND_PHASE]   = c.net_phase_off;
    s.confirm_n[KIND_FAST]  = c.det_fast_n;
    s.confirm_n[KIND_SLOW]  = c.det_slow_n;
    s.confirm_n[KIND_PHASE] = c.det_phase_n;
    s.confirm_m[KIND_FAST]  = c.det_fast_m;
    s.confirm_m[KIND_SLOW]  = c.det_slow_m;
    s.confirm_m[KIND_PHASE] = c.det_phase_m;
    return s;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam net_set_t SET_RESET = net_set_of(cfg_reset());

  // Slot position
  logic [SLOT_TICKS_LOG2-1:0] tick_in_slot;
  logic                       slot_start;
  logic                       slot_edge;
  logic                       eval_start;
  logic                       boundary_window;

  assign tick_in_slot    = tick_count[SLOT_TICKS_LOG2-1:0];
  assign slot_start      = tick_in_slot == '0;
  assign slot_edge       = tick_in_slot == SLOT_LAST;
  assign eval_start      = tick_in_slot == EVAL_TICK;
  assign boundary_window = !slot_start && (tick_in_slot < EVAL_TICK);

  // Set of the slot that ends at the next boundary, taken before a load at that boundary
  net_set_t set_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_q <= SET_RESET;
    end else if (slot_edge || set_reload) begin
      set_q <= net_set_of(cfg.active);
    end
  end

  // Restart and the off state clear the sums at once and the checks at their next compare
  logic restart;
  logic checks_clear_q;
  logic stage3_q;

  assign restart = vote.restart || (vote.state == NET_OFF);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checks_clear_q <= 1'b1;
    end else if (restart) begin
      checks_clear_q <= 1'b1;
    end else if (stage3_q) begin
      checks_clear_q <= 1'b0;
    end
  end

  // A restart between a boundary and its evaluation also spoils the slot that starts there
  logic restart_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_seen_q <= 1'b1;
    end else if (restart) begin
      restart_seen_q <= 1'b1;
    end else if (slot_start) begin
      restart_seen_q <= 1'b0;
    end
  end

  // Network events from the start of a slot to its evaluation
  logic event_now;
  logic event_this_q;
  logic event_ended_q;

  assign event_now = !net.net_valid || net.lost || net.in_reset || set_reload;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_this_q  <= 1'b1;
      event_ended_q <= 1'b1;
    end else if (slot_start) begin
      event_ended_q <= event_this_q || event_now;
      event_this_q  <= event_now;
    end else begin
      event_ended_q <= event_ended_q || event_now;
      event_this_q  <= event_this_q || event_now;
    end
  end

  // Boundary samples of the network time and the sys count
  net_time_t                 sample_q;
  logic                      sample_seen_q;
  logic                      sample_good_q;
  logic      [SYS_CNT_W-1:0] count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_q      <= '0;
      sample_seen_q <= 1'b0;
      sample_good_q <= 1'b0;
      count_q       <= '0;
    end else if (eval_start) begin
      sample_seen_q <= 1'b0;
      sample_good_q <= 1'b0;
    end else if (boundary_window) begin
      if (net.sample_valid && (net.sample_tick == '0)) begin
        sample_q      <= net.sample_time;
        sample_seen_q <= 1'b1;
        sample_good_q <= net.sample_net_valid;
      end
      if (snap.snap_valid && (snap.snap.tick == '0)) begin
        count_q <= snap.snap.sys_count;
      end
    end
  end

  // Latency compensation with the set in force from this boundary on
  net_time_t compensated;
  logic [NET_NSEC_W:0] nsec_less;

  assign nsec_less = {1'b0, sample_q.nsec} - (NET_NSEC_W + 1)'(cfg.active.net_latency);

  always_comb begin
    compensated = sample_q;
    if (nsec_less[NET_NSEC_W]) begin
      compensated.sec  = sample_q.sec - NET_SEC_W'(1);
      compensated.nsec = nsec_less[NET_NSEC_W-1:0] + NS_PER_SEC;
    end else begin
      compensated.nsec = nsec_less[NET_NSEC_W-1:0];
    end
  end

  // Stage 0: partial products of the sys count, time and validity at both slot ends
  logic                      stage1_q;
  logic      [SYS_CNT_W-1:0] base_count_q;
  logic      [SYS_CNT_W-1:0] measured;
  logic      [   PART_W-1:0] part_low_q;
  logic      [   PART_W-1:0] part_high_q;
  net_time_t                 end_time_q;
  net_time_t                 start_time_q;
  logic                      start_good_q;
  logic                      usable_q;
  logic                      missing_q;
  logic                      set_changed;

  assign measured = count_q - base_count_q;
  assign set_changed = (cfg.active.pri_inc != set_q.pri_inc) ||
      (cfg.active.sec_inc != set_q.sec_inc) || (cfg.active.net_latency != set_q.latency);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_q     <= 1'b0;
      base_count_q <= '0;
      part_low_q   <= '0;
      part_high_q  <= '0;
      end_time_q   <= '0;
      start_time_q <= '0;
      start_good_q <= 1'b0;
      usable_q     <= 1'b0;
      missing_q    <= 1'b0;
    end else begin
      stage1_q <= eval_start;
      if (restart) begin
        start_good_q <= 1'b0;
      end
      if (eval_start) begin
        base_count_q <= count_q;
        part_low_q <= PART_W'(measured[HALF_W-1:0]) * PART_W'(set_q.pri_inc);
        part_high_q <= PART_W'(measured[SYS_CNT_W-1:HALF_W]) * PART_W'(set_q.pri_inc);
        start_time_q <= end_time_q;
        end_time_q <= compensated;
        start_good_q <= sample_good_q && !restart && !restart_seen_q;
        usable_q     <= sample_good_q && start_good_q && !restart && !set_changed &&
            !event_ended_q && !event_now;
        missing_q <= !sample_seen_q;
      end
    end
  end

  // Stage 1: products with their fractions carried, elapsed network time, slot deviations
  logic [   PROD_W-1:0] pn_product;
  logic [SLOT_NS_W-1:0] nr_nominal;
  logic [   FRAC_W-1:0] pn_frac_q;
  logic [   FRAC_W-1:0] nr_frac_q;
  logic [NET_SEC_W-1:0] dsec;
  logic signed [ELAPSED_W-1:0] dnsec;
  logic signed [ELAPSED_W-1:0] elapsed;
  logic signed [RAW_W-1:0] nr_raw;
  logic signed [RAW_W-1:0] pn_raw;

  assign pn_product = PROD_W'(part_low_q) + (PROD_W'(part_high_q) << HALF_W) + PROD_W'(pn_frac_q);
  assign nr_nominal = (SLOT_NS_W'(set_q.sec_inc) << SLOT_TICKS_LOG2) + SLOT_NS_W'(nr_frac_q);
  assign dsec = end_time_q.sec - start_time_q.sec;
  assign dnsec = ELAPSED_W'(end_time_q.nsec) - ELAPSED_W'(start_time_q.nsec);
  assign elapsed = (dsec == NET_SEC_W'(1)) ? dnsec + ELAPSED_W'(NS_PER_SEC) : dnsec;
  assign nr_raw = RAW_W'(elapsed) - RAW_W'(nr_nominal[SLOT_NS_W-1:FRAC_W]);
  assign pn_raw = RAW_W'(pn_product[PROD_W-1:FRAC_W]) - RAW_W'(elapsed);

  // More than a second apart, or backwards, saturates with the sign of the elapsed error
  function automatic logic [NET_DEV_W-1:0] saturate(logic signed [RAW_W-1:0] raw, logic far,
                                                    logic behind);
    logic [NET_DEV_W-1:0] result;
    if (far) result = behind ? -DEV_HIGH : DEV_HIGH;
    else if (raw > DEV_LIMIT) result = DEV_HIGH;
    else if (raw < -DEV_LIMIT) result = -DEV_HIGH;
    else result = NET_DEV_W'(raw);
    return result;
  endfunction

  logic                 far_apart;
  logic                 backwards;
  logic                 nr_included;
  logic                 included;
  logic                 stage2_q;
  logic                 counted_q;
  logic [NET_DEV_W-1:0] nr_dev_q;
  logic [NET_DEV_W-1:0] pn_dev_q;

  assign backwards = dsec[NET_SEC_W-1];
  assign far_apart = backwards || (dsec > NET_SEC_W'(1));
  // NR does not involve clk_sys, so a slot the detector leaves out (a re-phase, a clk_sys
  // reset or stall) still counts for it. Only PN and the slot count need the detector's slot.
  assign nr_included = usable_q && !restart;
  assign included    = nr_included && det_counted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage2_q  <= 1'b0;
      counted_q <= 1'b0;
      nr_dev_q  <= '0;
      pn_dev_q  <= '0;
      pn_frac_q <= '0;
      nr_frac_q <= '0;
    end else begin
      stage2_q <= stage1_q;
      if (restart) begin
        pn_frac_q <= '0;
        nr_frac_q <= '0;
      end else if (stage1_q) begin
        if (included) pn_frac_q <= pn_product[FRAC_W-1:0];
        if (nr_included) nr_frac_q <= nr_nominal[FRAC_W-1:0];
      end
      if (stage1_q) begin
        counted_q <= included;
        nr_dev_q  <= nr_included ? saturate(nr_raw, far_apart, backwards) : '0;
        pn_dev_q  <= included ? saturate(pn_raw, far_apart, !backwards) : '0;
      end
    end
  end

  // Self-test value from the thresholds the checks compare against in this cycle
  logic [NET_THR_W-1:0] inj_on;
  logic [NET_THR_W-1:0] inj_off;
  logic [NET_DEV_W-1:0] inj_magnitude;
  logic [NET_DEV_W-1:0] inj_value;
  logic                 inject;

  assign inj_on = (inj_check < 2'(NET_KINDS)) ? set_q.thr_on[inj_check] : set_q.thr_on[KIND_FAST];
  assign inj_off = (inj_check < 2'(NET_KINDS)) ? set_q.thr_off[inj_check] :
      set_q.thr_off[KIND_FAST];

  always_comb begin
    if (inj_above) inj_magnitude = NET_DEV_W'(inj_on) + NET_DEV_W'(1);
    else if (inj_off != '0) inj_magnitude = NET_DEV_W'(inj_off) - NET_DEV_W'(1);
    else inj_magnitude = '0;
  end

  assign inj_value = inj_negative ? -inj_magnitude : inj_magnitude;
  assign inj_ready = !stage3_q;
  assign inject    = inj_valid && !stage3_q;

  // Stage 2 and 3: both series
  logic [1:0][NET_KINDS-1:0][NET_DEV_W-1:0] value;
  logic [1:0][NET_KINDS-1:0]                over_on;
  logic [1:0][NET_KINDS-1:0]                confirmed;
  logic [1:0][NET_KINDS-1:0]                st_done;
  logic [1:0][NET_KINDS-1:0]                st_over;
  logic [1:0][NET_KINDS-1:0]                st_under;
  logic [1:0][NET_DEV_W-1:0]                series_dev;

  assign series_dev[0] = nr_dev_q;
  assign series_dev[1] = pn_dev_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage3_q <= 1'b0;
    end else begin
      stage3_q <= stage2_q;
    end
  end

  for (genvar series = 0; series < 2; series++) begin : g_series
    wtb_net_series u_series (
        .clk         (clk),
        .rst_n       (rst_n),
        .clear       (restart),
        .dev_valid   (stage2_q),
        .dev         (series_dev[series]),
        .fast_shift  (set_q.fast_shift),
        .slow_shift  (set_q.slow_shift),
        .phase_leak  (set_q.phase_leak),
        .thr_on      (set_q.thr_on),
        .thr_off     (set_q.thr_off),
        .confirm_n   (set_q.confirm_n),
        .confirm_m   (set_q.confirm_m),
        .slot_index  (tick_count[TICK_LOW_W-1:SLOT_TICKS_LOG2]),
        .compare     (stage3_q),
        .checks_clear(checks_clear_q || restart),
        .inject      (inject),
        .inj_check   (inj_check),
        .inj_value   (inj_value),
        .value       (value[series]),
        .over_on     (over_on[series]),
        .confirmed   (confirmed[series]),
        .inj_done    (st_done[series]),
        .inj_over    (st_over[series]),
        .inj_under   (st_under[series])
    );
  end

  // Self-test answer: both series must agree, and a disagreement reads as over and under at once,
  // which is wrong for either injection
  logic inj_done_q;
  logic inj_off_zero_q;
  logic nr_over;
  logic nr_under;
  logic pn_over;
  logic pn_under;
  logic disagree;

  assign nr_over  = |(st_done[0] & st_over[0]);
  assign nr_under = |(st_done[0] & st_under[0]);
  assign pn_over  = |(st_done[1] & st_over[1]);
  assign pn_under = |(st_done[1] & st_under[1]);
  assign disagree = (nr_over != pn_over) || (nr_under != pn_under);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inj_done_q     <= 1'b0;
      inj_off_zero_q <= 1'b0;
    end else begin
      inj_done_q     <= inject;
      inj_off_zero_q <= inj_off == '0;
    end
  end

  assign inj_done     = inj_done_q;
  assign inj_off_zero = inj_off_zero_q;
  assign inj_over     = (nr_over && pn_over) || disagree;
  assign inj_under    = (nr_under && pn_under) || disagree;

  // Evaluation results for the vote
  logic eval_q;
  logic eval_counted_q;
  logic eval_missing_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eval_q         <= 1'b0;
      eval_counted_q <= 1'b0;
      eval_missing_q <= 1'b0;
    end else begin
      eval_q <= stage3_q && (vote.state != NET_OFF);
      if (stage3_q) begin
        eval_counted_q <= counted_q;
        eval_missing_q <= missing_q;
      end
    end
  end

  assign vote.eval           = eval_q;
  assign vote.nr_val         = value[0];
  assign vote.pn_val         = value[1];
  assign vote.nr_over_on     = over_on[0];
  assign vote.pn_over_on     = over_on[1];
  assign vote.nr_conf        = checks_clear_q ? '0 : confirmed[0];
  assign vote.pn_conf        = checks_clear_q ? '0 : confirmed[1];
  assign vote.slot_counted   = eval_counted_q;
  assign vote.sample_missing = eval_missing_q;

  assign stat.net_nr_val     = value[0];
  assign stat.net_pn_val     = value[1];

endmodule

// Failover controller. It owns the one-hot select and tells the output stage when the
// offset has to take up a switch or be cleared. After a failover we wait until no
// failover request other than the cross-check band has been seen for a whole slot,
// reload the primary at the next tick (re-phase) and restart the cross-check, then
// count the lockout in slots. Failback, a manual switch back and a commit that selects
// the primary all pass the same gate: lockout over, no request, no manual hold. The
// primary is reloaded once per sys_reload episode, and after a skipped tick the output
// stays invalid until that reload is done or eight ticks pass without one.
module wtb_fo_ctrl
  import wtb_pkg::*;
#(
    localparam int unsigned LOCKOUT_W  = 16,
    localparam int unsigned SLOW_WIN_W = $bits(cfg_reset().det_slow_win)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  tick,
    input  logic                  tick_skipped,
    input  logic                  snap_tick,
    input  logic                  tick_valid,
    input  logic                  tick_slot,
    input  logic                  tick_sys_reload,
    input  logic                  failover_req,
    input  logic                  failover_req_other,
    input  logic                  excursion_tgl,
    input  logic                  sys_failover,
    input  logic                  ref_down,
    input  logic                  manual_to_secondary,
    input  logic                  manual_to_primary,
    input  logic                  cfg_sel_secondary,
    input  logic [ LOCKOUT_W-1:0] lockout_slots,
    input  logic [SLOW_WIN_W-1:0] slow_win,
    input  logic                  pri_valid,
    input  logic                  secondary_valid,
    input  logic                  corr_next,
    output logic [           1:0] select,
    output logic                  switch_to_secondary,
    output logic                  switch_to_primary,
    output logic                  clear_offset,
    output logic                  reloading,
    output logic                  stale,
    output logic                  reload_req,
    output logic                  restart_tgl,
    output logic                  span,
    output logic                  holdover,
    output logic                  lockout,
    output logic                  both_bad
);

  localparam int unsigned SEL_PRIMARY = 0;
  localparam int unsigned SEL_SECONDARY = 1;
  localparam int unsigned SETTLE_CYCLES = 4;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam int unsigned QUIET_SLOTS = 2;
  localparam int unsigned QUIET_W = $clog2(QUIET_SLOTS + 1);
  localparam int unsigned HOLD_W = WIN_LOG2_MAX - WIN_LOG2_MIN + 2;
  localparam int unsigned IGNORED_SLOTS = 2;
  localparam int unsigned STALE_TICKS = 8;
  localparam int unsigned STALE_W = $clog2(STALE_TICKS);

  typedef enum logic [1:0] {
    SKIP_IDLE   = 2'd0,
    SKIP_WAIT   = 2'd1,
    SKIP_RELOAD = 2'd2
  } skip_state_e;

  typedef enum logic [2:0] {
    ST_PRIMARY  = 3'd0,
    ST_HOLDOVER = 3'd1,
    ST_REPHASE  = 3'd2,
    ST_SETTLE   = 3'd3,
    ST_LOCKOUT  = 3'd4,
    ST_READY    = 3'd5
  } state_e;

  // Slow window length in slots, for the request hold after clk_ref was away
  logic [HOLD_W-1:0] hold_slots;
  logic [       4:0] win_log2;

  always_comb begin
    win_log2 = 5'(slow_win);
    if (win_log2 < 5'(WIN_LOG2_MIN) || win_log2 > 5'(WIN_LOG2_MAX)) begin
      win_log2 = 5'(WIN_LOG2_MAX);
    end
    hold_slots = (HOLD_W'(1) << (win_log2 - 5'(WIN_LOG2_MIN))) + HOLD_W'(IGNORED_SLOTS);
  end

  // Requests as last seen from clk_ref. While clk_ref is away, and for a slow window of
  // fresh slots after it returns, we keep the request it last sent, so a ref reset can
  // neither drop a failover nor let a bad primary back in.
  logic              ref_down_q;
  logic              held_any_q;
  logic              held_other_q;
  logic [HOLD_W-1:0] hold_count_q;
  logic              hold_active;
  logic              request_any;
  logic              request_other;

  assign hold_active   = ref_down || (hold_count_q != '0);
  assign request_any   = (failover_req && !ref_down) || (hold_active && held_any_q);
  assign request_other = (failover_req_other && !ref_down) || (hold_active && held_other_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_down_q   <= 1'b0;
      held_any_q   <= 1'b0;
      held_other_q <= 1'b0;
      hold_count_q <= '0;
    end else begin
      ref_down_q <= ref_down;
      if (ref_down && !ref_down_q) begin
        held_any_q   <= failover_req;
        held_other_q <= failover_req_other;
      end
      if (ref_down) begin
        hold_count_q <= hold_slots;
      end else if (tick && tick_valid && tick_slot && (hold_count_q != '0)) begin
        hold_count_q <= hold_count_q - 1'b1;
      end
    end
  end

  // Requests that block the re-phase: anything but the band fault
  logic               blocking;
  logic [QUIET_W-1:0] quiet_q;
  logic               quiet;

  assign blocking = request_other || sys_failover;
  assign quiet    = quiet_q == QUIET_W'(QUIET_SLOTS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if (blocking) begin
      quiet_q <= '0;
    end else if (tick && tick_slot && !quiet) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // Band excursions from the cross-check, taken only from a running secondary
  logic excursion_seen_q;
  logic excursion;

  assign excursion = tick && tick_valid && !ref_down && (excursion_tgl != excursion_seen_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      excursion_seen_q <= 1'b0;
    end else if (tick) begin
      excursion_seen_q <= excursion_tgl;
    end
  end

  // Manual hold on the secondary, by command or by the committed selection
  logic cfg_sel_q;
  logic manual_hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_sel_q     <= cfg_sel_secondary;
      manual_hold_q <= cfg_sel_secondary;
    end else begin
      cfg_sel_q <= cfg_sel_secondary;
      if (manual_to_secondary || (cfg_sel_secondary && !cfg_sel_q)) begin
        manual_hold_q <= 1'b1;
      end else if (manual_to_primary || (!cfg_sel_secondary && cfg_sel_q)) begin
        manual_hold_q <= 1'b0;
      end
    end
  end

  // Reload after a lost clk_sys episode, on the first tick of the episode only. A
  // skipped tick with sys_reload also counts as a first tick: the ticks it jumped over
  // may have ended one episode and started the next.
  logic                reload_tick;
  logic                last_reload_q;
  logic [SETTLE_W-1:0] reload_settle_q;

  assign reload_tick = tick && tick_sys_reload && (!last_reload_q || tick_skipped);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_reload_q   <= 1'b0;
      reload_settle_q <= '0;
    end else begin
      if (tick) begin
        last_reload_q <= tick_sys_reload;
      end
      if (reload_tick) begin
        reload_settle_q <= SETTLE_W'(SETTLE_CYCLES);
      end else if (reload_settle_q != '0) begin
        reload_settle_q <= reload_settle_q - 1'b1;
      end
    end
  end

  assign reloading = (reload_settle_q != '0) || !pri_valid;

  // Stale time after a skipped tick
  skip_state_e               skip_state_q;
  logic        [STALE_W-1:0] skip_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skip_state_q <= SKIP_IDLE;
      skip_count_q <= '0;
    end else if (reload_tick) begin
      skip_state_q <= (skip_state_q == SKIP_IDLE && !tick_skipped) ? SKIP_IDLE : SKIP_RELOAD;
    end else if (tick && tick_skipped) begin
      skip_state_q <= SKIP_WAIT;
      skip_count_q <= '0;
    end else begin
      unique case (skip_state_q)
        SKIP_IDLE: ;
        SKIP_WAIT: begin
          if (tick && !tick_sys_reload) begin
            skip_count_q <= skip_count_q + 1'b1;
            if (skip_count_q == STALE_W'(STALE_TICKS - 1)) begin
              skip_state_q <= SKIP_IDLE;
            end
          end
        end
        SKIP_RELOAD: begin
          if (!reloading) begin
            skip_state_q <= SKIP_IDLE;
          end
        end
        default:   skip_state_q <= SKIP_WAIT;
      endcase
    end
  end

  assign stale = (tick && tick_skipped) || (skip_state_q == SKIP_WAIT) ||
      ((skip_state_q == SKIP_RELOAD) && reloading);

  // State machine
  state_e                 state_q;
  logic   [          1:0] select_q;
  logic   [LOCKOUT_W-1:0] lockout_q;
  logic   [ SETTLE_W-1:0] settle_q;
  logic                   restart_q;
  logic                   rephase_now;
  logic                   fail_now;
  logic                   gate_open;
  logic                   back_to_holdover;

  assign fail_now = request_any || sys_failover || manual_hold_q;
  assign rephase_now = (state_q == ST_REPHASE) && !blocking && tick && tick_valid && !ref_down &&
      !tick_sys_reload;
  // The band fault alone does not send us back: after a re-phase it stays set until the
  // restart has reached clk_ref and come back in the bundle. New excursions do.
  assign back_to_holdover = blocking || excursion;
  assign gate_open = !fail_now && !hold_active && !reloading && !stale && !corr_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q             <= ST_PRIMARY;
      select_q            <= 2'(1 << SEL_PRIMARY);
      lockout_q           <= '0;
      settle_q            <= '0;
      restart_q           <= 1'b0;
      switch_to_secondary <= 1'b0;
      switch_to_primary   <= 1'b0;
    end else begin
      switch_to_secondary <= 1'b0;
      switch_to_primary   <= 1'b0;
      if (rephase_now) begin
        restart_q <= !restart_q;
      end
      unique case (state_q)
        ST_PRIMARY: begin
          if (fail_now) begin
            state_q             <= ST_HOLDOVER;
            select_q            <= 2'(1 << SEL_SECONDARY);
            switch_to_secondary <= 1'b1;
          end
        end
        ST_HOLDOVER: begin
          if (quiet && !blocking) begin
            state_q <= ST_REPHASE;
          end
        end
        ST_REPHASE: begin
          if (blocking) begin
            state_q <= ST_HOLDOVER;
          end else if (rephase_now) begin
            state_q  <= ST_SETTLE;
            settle_q <= SETTLE_W'(SETTLE_CYCLES);
          end
        end
        ST_SETTLE: begin
          if (settle_q != '0) begin
            settle_q <= settle_q - 1'b1;
          end else if (pri_valid) begin
            state_q   <= (lockout_slots == '0) ? ST_READY : ST_LOCKOUT;
            lockout_q <= lockout_slots;
          end
        end
        ST_LOCKOUT: begin
          if (back_to_holdover) begin
            state_q <= ST_HOLDOVER;
          end else if (tick && tick_valid && tick_slot) begin
            lockout_q <= lockout_q - 1'b1;
            if (lockout_q == LOCKOUT_W'(1)) begin
              state_q <= ST_READY;
            end
          end
        end
        ST_READY: begin
          if (back_to_holdover) begin
            state_q <= ST_HOLDOVER;
          end else if (gate_open) begin
            state_q           <= ST_PRIMARY;
            select_q          <= 2'(1 << SEL_PRIMARY);
            switch_to_primary <= 1'b1;
          end
        end
        default: begin
          state_q  <= ST_HOLDOVER;
          select_q <= 2'(1 << SEL_SECONDARY);
        end
      endcase
    end
  end

  assign select = select_q;
  assign restart_tgl = restart_q;
  assign clear_offset = reload_tick;
  assign reload_req = reload_tick || rephase_now;
  assign holdover = (state_q == ST_HOLDOVER) || (state_q == ST_REPHASE) || (state_q == ST_SETTLE);
  assign lockout = state_q == ST_LOCKOUT;
  assign both_bad = select_q[SEL_SECONDARY] && (ref_down || !secondary_valid);

  // Span flag for the next snapshot: a reset, a lost clk_ref, a reload or a re-phase
  logic span_q;
  logic span_event;

  assign span_event = reload_req || (ref_down && !ref_down_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      span_q <= 1'b1;
    end else if (span_event) begin
      span_q <= 1'b1;
    end else if (snap_tick) begin
      span_q <= 1'b0;
    end
  end

  assign span = span_q || span_event;

endmodule

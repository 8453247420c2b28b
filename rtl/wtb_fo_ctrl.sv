// Failover controller. It owns the one-hot select and tells the output stage when the
// offset has to take up a switch or be cleared. After a failover we wait until no
// failover request other than the cross-check band has been seen for a whole slot,
// reload the primary at the next tick (re-phase) and restart the cross-check, then
// count the lockout in slots. Failback, a manual switch back and a commit that selects
// the primary all pass the same gate: lockout over, no request, no manual hold. The
// primary is reloaded once per sys_reload episode, and after a skipped tick the output
// stays invalid until that reload is done or eight ticks pass without one. A stall that
// ends while clk_ref restarts from a reset cannot be declared by clk_ref, so we reload
// the primary ourselves at the first tick with a valid secondary. A failover before the
// interpolator's first load since reset selects the secondary at once but takes up the
// switch gap only after that load, and one before the primary was first valid clears the
// offset instead. A secondary distrusted by the vote is never selected: on the primary
// a request that meets it waits and raises both_bad, and on the secondary it fails back
// at once unless the primary is blamed as well. All state sits in one register that a
// lockstep copy stores inverted.
module wtb_fo_ctrl
  import wtb_pkg::*;
#(
    parameter bit INVERT_STATE = 1'b0,
    localparam int unsigned LOCKOUT_W = FO_LOCKOUT_W,
    localparam int unsigned SLOW_WIN_W = $bits(cfg_reset().det_slow_win),
    localparam int unsigned SETTLE_CYCLES = 4,
    localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1),
    localparam int unsigned QUIET_SLOTS = 2,
    localparam int unsigned QUIET_W = $clog2(QUIET_SLOTS + 1),
    localparam int unsigned IGNORED_SLOTS = 2,
    localparam int unsigned HOLD_SLOTS_MAX = (1 << (WIN_LOG2_MAX - WIN_LOG2_MIN)) + IGNORED_SLOTS,
    localparam int unsigned HOLD_W = $clog2(HOLD_SLOTS_MAX + 1),
    localparam int unsigned STALE_TICKS = 8,
    localparam int unsigned STALE_W = $clog2(STALE_TICKS),
    localparam int unsigned SKIP_W = 2,
    localparam int unsigned MODE_W = 3,
    localparam int unsigned STATE_W = FO_STATE_W
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  tick,
    input  logic                  tick_skipped,
    input  logic                  sys_stall,
    input  logic                  ref_restarting,
    input  logic                  snap_tick,
    input  logic                  tick_valid,
    input  logic                  tick_slot,
    input  logic                  tick_sys_reload,
    input  logic                  failover_req,
    input  logic                  failover_req_other,
    input  logic                  excursion_tgl,
    input  logic                  sys_failover,
    input  logic                  ref_down,
    input  logic                  sec_distrusted,
    input  logic                  pri_blamed,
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
    output logic                  both_bad,
    output logic [   STATE_W-1:0] state_out
);

  localparam int unsigned SEL_PRIMARY = 0;
  localparam int unsigned SEL_SECONDARY = 1;

  typedef enum logic [SKIP_W-1:0] {
    SKIP_IDLE   = 2'd0,
    SKIP_WAIT   = 2'd1,
    SKIP_RELOAD = 2'd2,
    SKIP_SEED   = 2'd3
  } skip_state_e;

  typedef enum logic [MODE_W-1:0] {
    ST_PRIMARY  = 3'd0,
    ST_HOLDOVER = 3'd1,
    ST_REPHASE  = 3'd2,
    ST_SETTLE   = 3'd3,
    ST_LOCKOUT  = 3'd4,
    ST_READY    = 3'd5
  } mode_e;

  typedef struct packed {
    logic ref_down;
    logic held_any;
    logic held_other;
    logic held_distrusted;
    logic held_blamed;
    logic [HOLD_W-1:0] hold_count;
    logic [QUIET_W-1:0] quiet;
    logic excursion_seen;
    logic cfg_sel;
    logic manual_hold;
    logic last_reload;
    logic [SETTLE_W-1:0] reload_settle;
    skip_state_e skip;
    logic [STALE_W-1:0] skip_count;
    mode_e mode;
    logic [1:0] select;
    logic [LOCKOUT_W-1:0] lockout;
    logic [SETTLE_W-1:0] settle;
    logic restart;
    logic switch_to_secondary;
    logic switch_to_primary;
    logic primary_loaded;
    logic secondary_loaded;
    logic gap_pending;
    logic span;
  } state_t;

  localparam state_t STATE_MASK = INVERT_STATE ? '1 : '0;

  if ($bits(state_t) != STATE_W) begin : g_state_width
    $error("FO_STATE_W does not match the controller state");
  end

  state_t              state_q;
  state_t              state;
  state_t              next;
  state_t              reset_value;

  // Slow window length in slots, for the request hold after clk_ref was away
  logic   [HOLD_W-1:0] hold_slots;
  logic   [       4:0] win_log2;

  always_comb begin
    win_log2 = 5'(slow_win);
    if (win_log2 < 5'(WIN_LOG2_MIN) || win_log2 > 5'(WIN_LOG2_MAX)) begin
      win_log2 = 5'(WIN_LOG2_MAX);
    end
    hold_slots = (HOLD_W'(1) << (win_log2 - 5'(WIN_LOG2_MIN))) + HOLD_W'(IGNORED_SLOTS);
  end

  // Requests as last seen from clk_ref. While clk_ref is away, and for a slow window of
  // fresh slots after it returns, we keep the request it last sent, so a ref reset can
  // neither drop a failover nor let a bad primary back in. The vote levels are kept the
  // same way, because the vote forgets its episodes in a ref reset.
  logic hold_active;
  logic hold_start;
  logic held_any;
  logic held_other;
  logic held_distrusted;
  logic held_blamed;
  logic request_any;
  logic request_other;
  logic distrusted;
  logic blamed;

  // The held pair still belongs to the previous outage in the first cycle of a new one, so
  // that cycle takes the live request instead.
  assign hold_active     = ref_down || (state.hold_count != '0);
  assign hold_start      = ref_down && !state.ref_down;
  assign held_any        = hold_start ? failover_req : state.held_any;
  assign held_other      = hold_start ? failover_req_other : state.held_other;
  assign request_any     = (failover_req && !ref_down) || (hold_active && held_any);
  assign request_other   = (failover_req_other && !ref_down) || (hold_active && held_other);

  assign held_distrusted = hold_start ? sec_distrusted : state.held_distrusted;
  assign held_blamed     = hold_start ? pri_blamed : state.held_blamed;
  assign distrusted      = sec_distrusted || (hold_active && held_distrusted);
  assign blamed          = pri_blamed || (hold_active && held_blamed);

  // Requests that block the re-phase: anything but the band fault
  logic blocking;
  logic quiet;

  assign blocking = request_other || sys_failover;
  assign quiet    = state.quiet == QUIET_W'(QUIET_SLOTS);

  // Band excursions from the cross-check, taken only from a running secondary
  logic excursion;

  assign excursion = tick && tick_valid && !ref_down && (excursion_tgl != state.excursion_seen);

  // Reload after a lost clk_sys episode, on the first tick of the episode only. A
  // skipped tick with sys_reload also counts as a first tick: the ticks it jumped over
  // may have ended one episode and started the next.
  logic reload_tick;

  logic seed_stall;
  logic seed_reload;

  assign seed_stall = sys_stall && ref_restarting;
  assign seed_reload = (state.skip == SKIP_SEED) && tick_valid;
  assign reload_tick = tick && ((tick_sys_reload && (!state.last_reload || tick_skipped)) ||
      seed_reload);
  assign reloading = (state.reload_settle != '0) || !pri_valid;

  // Controller decisions
  logic rephase_now;
  logic fail_request;
  logic fail_now;
  logic switch_ready;
  logic gate_open;
  logic back_to_holdover;
  logic fall_back;

  assign fail_request = request_any || sys_failover;
  assign fail_now = fail_request || state.manual_hold;
  assign rephase_now = (state.mode == ST_REPHASE) && !blocking && !distrusted && tick &&
      tick_valid && !ref_down && !tick_sys_reload;
  // The band fault alone does not send us back: after a re-phase it stays set until the
  // restart has reached clk_ref and come back in the bundle. New excursions do.
  assign back_to_holdover = blocking || excursion;
  assign switch_ready = !reloading && !stale && !corr_next;
  assign gate_open = !fail_now && !hold_active && switch_ready;

  // A distrusted secondary with a sound primary: back to the primary without the gate
  assign fall_back = distrusted && !blamed && switch_ready;

  // Interpolator loaded since reset
  logic secondary_loaded;

  assign secondary_loaded = state.secondary_loaded || secondary_valid;

  // Span flag for the next snapshot: a reset, a lost clk_ref or a reload. A re-phase moves
  // the primary but no cycle count, so it leaves the detector's slot alone. The cross-check
  // drops the pair across it through the restart.
  logic span_q;
  logic span_event;

  assign span_q     = state.span;
  assign span_event = reload_tick || (ref_down && !state.ref_down);

  always_comb begin
    reset_value             = '0;
    reset_value.cfg_sel     = cfg_sel_secondary;
    reset_value.manual_hold = cfg_sel_secondary;
    reset_value.skip        = SKIP_IDLE;
    reset_value.mode        = ST_PRIMARY;
    reset_value.select      = 2'(1 << SEL_PRIMARY);
    reset_value.span        = 1'b1;
  end

  always_comb begin
    next = state;

    // Request hold
    next.ref_down = ref_down;
    next.held_any = held_any;
    next.held_other = held_other;
    next.held_distrusted = held_distrusted;
    next.held_blamed = held_blamed;
    if (ref_down) begin
      next.hold_count = hold_slots;
    end else if (tick && tick_valid && tick_slot && (state.hold_count != '0)) begin
      next.hold_count = state.hold_count - 1'b1;
    end

    // Quiet slots
    if (blocking) begin
      next.quiet = '0;
    end else if (tick && tick_slot && !quiet) begin
      next.quiet = state.quiet + 1'b1;
    end

    if (tick) begin
      next.excursion_seen = excursion_tgl;
    end

    // Manual hold on the secondary, by command or by the committed selection
    next.cfg_sel = cfg_sel_secondary;
    if (manual_to_secondary || (cfg_sel_secondary && !state.cfg_sel)) begin
      next.manual_hold = 1'b1;
    end else if (manual_to_primary || (!cfg_sel_secondary && state.cfg_sel)) begin
      next.manual_hold = 1'b0;
    end

    // Reload settling
    if (tick) begin
      next.last_reload = tick_sys_reload;
    end
    if (reload_tick) begin
      next.reload_settle = SETTLE_W'(SETTLE_CYCLES);
    end else if (state.reload_settle != '0) begin
      next.reload_settle = state.reload_settle - 1'b1;
    end

    // Stale time after a skipped tick or a stall
    if (seed_stall) begin
      next.skip = SKIP_SEED;
    end else if (reload_tick) begin
      next.skip = (state.skip == SKIP_IDLE && !tick_skipped) ? SKIP_IDLE : SKIP_RELOAD;
    end else if ((tick && tick_skipped && (state.skip != SKIP_SEED)) ||
                 (sys_stall && (state.skip == SKIP_IDLE))) begin
      next.skip       = SKIP_WAIT;
      next.skip_count = '0;
    end else begin
      unique case (state.skip)
        SKIP_IDLE: ;
        SKIP_SEED: ;
        SKIP_WAIT: begin
          if (tick && !tick_sys_reload) begin
            next.skip_count = state.skip_count + 1'b1;
            if (state.skip_count == STALE_W'(STALE_TICKS - 1)) begin
              next.skip = SKIP_IDLE;
            end
          end
        end
        SKIP_RELOAD: begin
          if (!reloading) begin
            next.skip = SKIP_IDLE;
          end
        end
        default:   ;
      endcase
    end

    // State machine
    next.primary_loaded      = state.primary_loaded || pri_valid;
    next.secondary_loaded    = secondary_loaded;
    next.switch_to_secondary = state.gap_pending && secondary_loaded;
    next.switch_to_primary   = 1'b0;
    next.gap_pending         = state.gap_pending && !secondary_loaded;
    if (rephase_now) begin
      next.restart = !state.restart;
    end
    unique case (state.mode)
      ST_PRIMARY: begin
        if (fail_now && !distrusted) begin
          next.mode                = ST_HOLDOVER;
          next.select              = 2'(1 << SEL_SECONDARY);
          next.switch_to_secondary = secondary_loaded;
          next.gap_pending         = !secondary_loaded;
        end
      end
      ST_HOLDOVER: begin
        if (quiet && !blocking) begin
          next.mode = ST_REPHASE;
        end
      end
      ST_REPHASE: begin
        if (blocking) begin
          next.mode = ST_HOLDOVER;
        end else if (rephase_now) begin
          next.mode   = ST_SETTLE;
          next.settle = SETTLE_W'(SETTLE_CYCLES);
        end
      end
      ST_SETTLE: begin
        if (state.settle != '0) begin
          next.settle = state.settle - 1'b1;
        end else if (pri_valid) begin
          next.mode    = (lockout_slots == '0) ? ST_READY : ST_LOCKOUT;
          next.lockout = lockout_slots;
        end
      end
      ST_LOCKOUT: begin
        if (back_to_holdover) begin
          next.mode = ST_HOLDOVER;
        end else if (tick && tick_valid && tick_slot) begin
          next.lockout = state.lockout - 1'b1;
          if (state.lockout == LOCKOUT_W'(1)) begin
            next.mode = ST_READY;
          end
        end
      end
      ST_READY: begin
        if (back_to_holdover) begin
          next.mode = ST_HOLDOVER;
        end else if (gate_open) begin
          next.mode              = ST_PRIMARY;
          next.select            = 2'(1 << SEL_PRIMARY);
          next.switch_to_primary = 1'b1;
        end
      end
      default: begin
        next.mode   = ST_HOLDOVER;
        next.select = 2'(1 << SEL_SECONDARY);
      end
    endcase

    // Fall back from a distrusted secondary, dropping any re-phase and lockout
    if ((state.mode != ST_PRIMARY) && fall_back) begin
      next.mode              = ST_PRIMARY;
      next.select            = 2'(1 << SEL_PRIMARY);
      next.switch_to_primary = 1'b1;
    end

    // Span
    if (span_event) begin
      next.span = 1'b1;
    end else if (snap_tick) begin
      next.span = 1'b0;
    end
  end

  // State register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= reset_value ^ STATE_MASK;
    end else begin
      state_q <= next ^ STATE_MASK;
    end
  end

  assign state = state_q ^ STATE_MASK;

  // Outputs
  assign stale = (tick && tick_skipped) || sys_stall || (state.skip == SKIP_WAIT) ||
      (state.skip == SKIP_SEED) || ((state.skip == SKIP_RELOAD) && reloading) ||
      state.gap_pending;
  assign select = state.select;
  assign switch_to_secondary = state.switch_to_secondary;
  assign switch_to_primary = state.switch_to_primary;
  assign restart_tgl = state.restart;
  // On the secondary the offset is kept through a reload, because the interpolator runs on
  // across the stall and a cleared positive offset would pull the output back. While the
  // switch gap waits we hold the offset at zero, so a holdover correction taken up at the
  // first load does not add to the gap that follows it. A primary that was never valid
  // since reset still holds zero, so its switch clears the offset instead of taking the gap.
  assign clear_offset = (reload_tick && state.select[SEL_PRIMARY]) || state.gap_pending ||
      (state.switch_to_secondary && !state.primary_loaded);
  assign reload_req = reload_tick || rephase_now;
  assign holdover = (state.mode == ST_HOLDOVER) || (state.mode == ST_REPHASE) ||
      (state.mode == ST_SETTLE);
  assign lockout = state.mode == ST_LOCKOUT;
  assign both_bad = state.select[SEL_SECONDARY] ?
      (ref_down || !secondary_valid || (distrusted && blamed)) : (distrusted && fail_request);
  assign span = span_q || span_event;
  assign state_out = state;

endmodule

// The rules of the proofs of formal/ as concurrent assertions, bound into the units

// Failover controller
module wtb_fo_ctrl_sva
  import wtb_pkg::*;
#(
    localparam int unsigned SLOW_WIN_W = $bits(cfg_reset().det_slow_win)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  tick,
    input logic                  tick_valid,
    input logic                  tick_slot,
    input logic                  failover_req,
    input logic                  sys_failover,
    input logic                  ref_down,
    input logic                  sec_distrusted,
    input logic [SLOW_WIN_W-1:0] slow_win,
    input logic                  pri_valid,
    input logic                  secondary_valid,
    input logic [           1:0] select,
    input logic                  switch_to_secondary,
    input logic                  clear_offset,
    input logic                  stale,
    input logic                  holdover,
    input logic                  lockout,
    input logic                  rephase_now
);

  localparam logic [1:0] SELECT_PRIMARY = 2'b01;
  localparam logic [1:0] SELECT_SECONDARY = 2'b10;
  localparam int unsigned SWITCH_LIMIT = 11;
  localparam int unsigned TICK_SWITCH_LIMIT = 10;

  // Distrust of the secondary, live or held over a clk_ref outage
  logic distrust;

  wtb_prop_distrust u_distrust (
      .clk           (clk),
      .rst_n         (rst_n),
      .tick          (tick),
      .tick_valid    (tick_valid),
      .tick_slot     (tick_slot),
      .ref_down      (ref_down),
      .sec_distrusted(sec_distrusted),
      .slow_win      (slow_win),
      .distrust      (distrust)
  );

  a_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(select))
  else $error("ASSERTION FAILED: failover select is not one-hot");

  a_states_on_secondary :
  assert property (@(posedge clk) disable iff (!rst_n) holdover || lockout |-> select == SELECT_SECONDARY)
  else $error("ASSERTION FAILED: holdover or lockout on the primary");

  // The switch bounds hold while the secondary is trusted
  a_fault_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
      sys_failover && select == SELECT_PRIMARY && !distrust
      |-> ##[0:SWITCH_LIMIT] select == SELECT_SECONDARY || !sys_failover || distrust)
  else $error("ASSERTION FAILED: clk_sys fault with failover not switched in time");

  a_tick_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
      tick && tick_valid && failover_req && !ref_down && select == SELECT_PRIMARY && !distrust
      |-> ##[1:TICK_SWITCH_LIMIT] select == SELECT_SECONDARY || distrust)
  else $error("ASSERTION FAILED: failover request of the bundle not switched in time");

  a_no_distrusted_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
      distrust && select == SELECT_PRIMARY |=> select == SELECT_PRIMARY)
  else $error("ASSERTION FAILED: select moved onto a distrusted secondary");

  a_no_distrusted_rephase :
  assert property (@(posedge clk) disable iff (!rst_n) !(rephase_now && distrust))
  else $error("ASSERTION FAILED: re-phase from a distrusted secondary");

  // Sources seen valid since reset
  logic primary_seen;
  logic secondary_seen;

  wtb_prop_seen #(
      .WIDTH(2)
  ) u_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .level({pri_valid, secondary_valid}),
      .seen ({primary_seen, secondary_seen})
  );

  a_gap_secondary_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) switch_to_secondary |-> secondary_seen)
  else $error("ASSERTION FAILED: switch gap taken against an interpolator never loaded");

  a_gap_wait_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      select == SELECT_SECONDARY && !secondary_seen |-> stale)
  else $error("ASSERTION FAILED: output not held invalid while the switch gap waits");

  a_gap_primary_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      switch_to_secondary && !primary_seen |-> clear_offset)
  else $error("ASSERTION FAILED: switch gap taken against a primary never valid");

endmodule

// Commit controller
module wtb_commit_ctrl_sva #(
    parameter int unsigned TIMEOUT_W = 16
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [TIMEOUT_W-1:0] timeout_limit,
    input logic                 ref_in_reset,
    input logic                 ref_stalled,
    input logic                 commit_start,
    input logic                 tick,
    input logic                 tick_cfg_load,
    input logic                 tick_lkg_load,
    input logic                 tick_lkg_update,
    input logic                 active_we,
    input logic                 active_from_lkg,
    input logic                 lkg_we,
    input logic                 pending,
    input logic                 timeout_event
);

  a_commit_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_we && !active_from_lkg |-> pending && (tick && tick_cfg_load || timeout_event))
  else $error("ASSERTION FAILED: shadow set loaded without a pending commit");

  a_rollback_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_we && active_from_lkg |-> tick && tick_lkg_load)
  else $error("ASSERTION FAILED: LKG set loaded without a rollback");

  a_lkg_update :
  assert property (@(posedge clk) disable iff (!rst_n) lkg_we |-> tick && tick_lkg_update)
  else $error("ASSERTION FAILED: LKG set written without an update");

  a_pending_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(pending) |-> $past(commit_start))
  else $error("ASSERTION FAILED: commit pending without a request");

  // Cycles of a pending commit with clk_ref away, restarted by an observed tick
  logic [TIMEOUT_W:0] away_q;
  logic               loaded_q;

  wtb_commit_away #(
      .TIMEOUT_W(TIMEOUT_W)
  ) u_away (
      .clk            (clk),
      .rst_n          (rst_n),
      .pending        (pending),
      .tick           (tick),
      .ref_in_reset   (ref_in_reset),
      .ref_stalled    (ref_stalled),
      .active_we      (active_we),
      .active_from_lkg(active_from_lkg),
      .away           (away_q),
      .loaded         (loaded_q)
  );

  a_timeout_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      !loaded_q |-> away_q <= (TIMEOUT_W + 1)'(timeout_limit))
  else $error("ASSERTION FAILED: commit timeout did not load the shadow set in time");

endmodule

// Configuration sets
module wtb_cfg_sets_sva
  import wtb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic active_we,
    input logic active_from_lkg,
    input logic lkg_we,
    input cfg_t shadow,
    input cfg_t active,
    input cfg_t lkg,
    input logic integrity_error
);

  a_active_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 active == ($past(active_we) ? ($past(active_from_lkg) ? $past(lkg) : $past(shadow))
                                      : $past(active)))
  else $error("ASSERTION FAILED: active set changed other than whole");

  a_lkg_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 lkg == ($past(lkg_we) ? $past(active) : $past(lkg)))
  else $error("ASSERTION FAILED: LKG set changed other than whole");

  a_integrity :
  assert property (@(posedge clk) disable iff (!rst_n) !integrity_error)
  else $error("ASSERTION FAILED: integrity fault without a flipped bit");

endmodule

// Fault core reactions, for a configuration that held over the last edge
module wtb_fault_core_sva
  import wtb_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input fault_vec_t               fault_levels,
    input fault_cfg_t [FAULT_N-1:0] fault_cfg,
    input fault_vec_t               status,
    input fault_vec_t               confirm,
    input react_t                   react_level
);

  fault_vec_t armed;
  react_t     react_want;
  logic       failover_want;

  always_comb begin
    react_want = '0;
    failover_want = 1'b0;
    for (int unsigned i = 0; i < FAULT_N; i++) begin
      armed[i] = fault_levels[i] & fault_cfg[i].enable;
      react_want.irq |= status[i] & fault_cfg[i].react.irq;
      react_want.nmi |= status[i] & fault_cfg[i].react.nmi;
      react_want.reset |= status[i] & fault_cfg[i].react.reset;
      react_want.safe |= status[i] & fault_cfg[i].react.safe;
      failover_want |= armed[i] & fault_cfg[i].react.failover;
    end
  end

  a_confirm_status :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (confirm & ~status) == '0)
  else $error("ASSERTION FAILED: confirmation without its status bit");

  a_react_levels :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 $stable(fault_cfg) |-> react_level.irq == react_want.irq &&
      react_level.nmi == react_want.nmi && react_level.reset == react_want.reset &&
      (!react_want.safe || react_level.safe))
  else $error("ASSERTION FAILED: reaction does not follow the status bits");

  a_react_failover :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 $stable(fault_cfg) |-> react_level.failover == $past(failover_want))
  else $error("ASSERTION FAILED: failover request does not follow the live inputs");

endmodule

// Lockstep comparator, for both copies: quiet without a flipped bit
module wtb_lockstep_cmp_sva (
    input logic clk,
    input logic rst_n,
    input logic mismatch
);

  a_lockstep_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !mismatch)
  else $error("ASSERTION FAILED: lockstep mismatch without a flipped bit");

endmodule

// Output stage
module wtb_out_stage_sva
  import wtb_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input time_t      out_time,
    input logic       out_valid,
    input tb_status_t out_status,
    input logic       monotonic_fault
);

  a_out_never_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && $past(out_valid) && $past(rst_n) |-> out_time >= $past(out_time))
  else $error("ASSERTION FAILED: output decreased while valid");

  a_hold_reported :
  assert property (@(posedge clk) disable iff (!rst_n) out_status.guard_hold |-> monotonic_fault)
  else $error("ASSERTION FAILED: held output without the monotonic fault");

endmodule

// Sys-side fault event crossing. Events are the rising edges of the level that clk_sys samples
// out of reset, and every pulse that clk_ref takes must be paid for by one of them. A clk_ref
// reset cuts the credit to one, for the waiting events merged into one send or for the event
// in flight that is sent again.
module wtb_event_bridge_sva (
    input logic clk_sys,
    input logic rst_sys_n,
    input logic clk_ref,
    input logic rst_ref_n,
    input logic level,
    input logic in_flight,
    input logic waiting,
    input logic event_seen,
    input logic send,
    input logic pulse
);

  localparam int unsigned CREDIT_W = 3;
  localparam logic [CREDIT_W-1:0] CREDIT_MAX = 3'd3;

  logic [CREDIT_W-1:0] events_q = '0;
  logic [CREDIT_W-1:0] delivered_q = '0;
  logic [CREDIT_W-1:0] credit;
  logic                level_q = 1'b0;
  logic                carry;

  // A flag still unknown before the first clk_sys edge counts as set
  assign credit = events_q - delivered_q;
  assign carry  = credit != '0 || in_flight !== 1'b0 || waiting !== 1'b0;

  always @(posedge clk_sys) begin
    level_q <= rst_sys_n && level;
    if (rst_sys_n && level && !level_q && credit != CREDIT_MAX) events_q <= events_q + 1'b1;
  end

  always @(posedge clk_ref) begin
    if (!rst_ref_n) delivered_q <= events_q - CREDIT_W'(carry);
    else if (pulse) delivered_q <= delivered_q + 1'b1;
  end

  a_pulse_paid :
  assert property (@(posedge clk_ref) disable iff (!rst_ref_n) pulse |-> credit != '0)
  else $error("ASSERTION FAILED: fault event pulse without an undelivered event");

  // Until the first reset after power-up: at most one event in flight, and no send without
  // an event waiting
  logic [1:0] sent_q = '0;
  logic [1:0] pulses_q = '0;
  logic       waiting_q = 1'b0;
  logic       sys_up_q = 1'b0;
  logic       ref_up_q = 1'b0;
  logic       sys_again_q = 1'b0;
  logic       ref_again_q = 1'b0;
  logic       first_run;

  assign first_run = sys_up_q && ref_up_q && !sys_again_q && !ref_again_q;

  always @(posedge clk_sys) begin
    if (rst_sys_n) sys_up_q <= 1'b1;
    else if (sys_up_q) sys_again_q <= 1'b1;
    if (rst_sys_n && send) sent_q <= sent_q + 1'b1;
    if (rst_sys_n && event_seen && !send) waiting_q <= 1'b1;
    if (rst_sys_n && send && !event_seen) waiting_q <= 1'b0;
  end

  always @(posedge clk_ref) begin
    if (rst_ref_n) ref_up_q <= 1'b1;
    else if (ref_up_q) ref_again_q <= 1'b1;
    if (rst_ref_n && pulse) pulses_q <= pulses_q + 1'b1;
  end

  a_one_in_flight :
  assert property (@(posedge clk_ref) first_run |-> 2'(sent_q - pulses_q) <= 2'd1)
  else $error("ASSERTION FAILED: more than one fault event in flight");

  a_send_owed :
  assert property (@(posedge clk_sys) first_run && rst_sys_n && send && !event_seen |-> waiting_q)
  else $error("ASSERTION FAILED: fault event sent with none waiting");

endmodule

bind wtb_fo_ctrl wtb_fo_ctrl_sva u_fo_ctrl_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .tick               (tick),
    .tick_valid         (tick_valid),
    .tick_slot          (tick_slot),
    .failover_req       (failover_req),
    .sys_failover       (sys_failover),
    .ref_down           (ref_down),
    .sec_distrusted     (sec_distrusted),
    .slow_win           (slow_win),
    .pri_valid          (pri_valid),
    .secondary_valid    (secondary_valid),
    .select             (select),
    .switch_to_secondary(switch_to_secondary),
    .clear_offset       (clear_offset),
    .stale              (stale),
    .holdover           (holdover),
    .lockout            (lockout),
    .rephase_now        (rephase_now)
);

bind wtb_commit_ctrl wtb_commit_ctrl_sva #(
    .TIMEOUT_W(TIMEOUT_W)
) u_commit_ctrl_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .timeout_limit  (timeout_limit),
    .ref_in_reset   (ref_in_reset),
    .ref_stalled    (ref_stalled),
    .commit_start   (commit_start),
    .tick           (tick),
    .tick_cfg_load  (tick_cfg_load),
    .tick_lkg_load  (tick_lkg_load),
    .tick_lkg_update(tick_lkg_update),
    .active_we      (active_we),
    .active_from_lkg(active_from_lkg),
    .lkg_we         (lkg_we),
    .pending        (pending),
    .timeout_event  (timeout_event)
);

bind wtb_cfg_sets wtb_cfg_sets_sva u_cfg_sets_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .active_we      (active_we),
    .active_from_lkg(active_from_lkg),
    .lkg_we         (lkg_we),
    .shadow         (shadow),
    .active         (active),
    .lkg            (lkg),
    .integrity_error(integrity_error)
);

bind wtb_fault_core wtb_fault_core_sva u_fault_core_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .fault_levels(fault_levels),
    .fault_cfg   (fault_cfg),
    .status      (status),
    .confirm     (confirm),
    .react_level (react_level)
);

bind wtb_lockstep_cmp wtb_lockstep_cmp_sva u_lockstep_cmp_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .mismatch(mismatch)
);

bind wtb_out_stage wtb_out_stage_sva u_out_stage_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .out_time       (out_time),
    .out_valid      (out_valid),
    .out_status     (out_status),
    .monotonic_fault(monotonic_fault)
);

bind wtb_event_bridge wtb_event_bridge_sva u_event_bridge_sva (
    .clk_sys   (clk_sys),
    .rst_sys_n (rst_sys_n),
    .clk_ref   (clk_ref),
    .rst_ref_n (rst_ref_n),
    .level     (level),
    .in_flight (in_flight_q),
    .waiting   (waiting_q),
    .event_seen(event_seen),
    .send      (send),
    .pulse     (pulse)
);

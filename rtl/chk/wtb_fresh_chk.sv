// Assertions of a freshness channel: each event held, taken and judged exactly once
module wtb_fresh_chk
  import wtb_fresh_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         restart,
    input logic         seen,
    input logic         accept,
    input logic         take,
    input logic         wb_valid,
    input logic         stale_q,
    input fresh_slot_t  slot_q,
    input fresh_state_t state_q
);

  // Attempts start one cycle after the reset ends, so a multi-cycle property never starts on
  // the edge at which the reset is released.
  logic settled_q;

  always_ff @(posedge clk) settled_q <= rst_n;

  // Held event
  property event_held;
    @(posedge clk) disable iff (!rst_n || !settled_q) accept |=> slot_q.evt.valid && !slot_q.evt.overrun;
  endproperty

  property event_kept_until_taken;
    @(posedge clk) disable iff (!rst_n || !settled_q) slot_q.evt.valid && !take && !restart && !seen |=> $stable(
        slot_q
    );
  endproperty

  property taken_event_leaves;
    @(posedge clk) disable iff (!rst_n || !settled_q) take && slot_q.evt.valid && !accept |=> !slot_q.evt.valid;
  endproperty

  property overrun_only_when_full;
    @(posedge clk) disable iff (!rst_n || !settled_q) seen && !accept && !restart |-> slot_q.evt.valid && !take;
  endproperty

  // Visits and write-backs
  property visit_every_four;
    @(posedge clk) disable iff (!rst_n || !settled_q) take |=> !take [* 3] ##1 take;
  endproperty

  property writeback_of_visit;
    @(posedge clk) disable iff (!rst_n || !settled_q) take |-> ##3 wb_valid;
  endproperty

  property writeback_only_after_visit;
    @(posedge clk) disable iff (!rst_n || !settled_q) wb_valid |-> $past(
        take, 3
    );
  endproperty

  property restart_clears;
    @(posedge clk) disable iff (!rst_n || !settled_q) restart |=> state_q == '0 && !slot_q.evt.valid && stale_q;
  endproperty

  // Judged state
  property alarm_with_cause;
    @(posedge clk) disable iff (!rst_n || !settled_q) state_q.alarm == (state_q.cause != '0);
  endproperty

  property open_needs_armed;
    @(posedge clk) disable iff (!rst_n || !settled_q) state_q.open |-> state_q.armed;
  endproperty

  a_event_held :
  assert property (event_held)
  else $error("ASSERTION FAILED: accepted event not held");
  a_event_kept_until_taken :
  assert property (event_kept_until_taken)
  else $error("ASSERTION FAILED: held event changed before its visit");
  a_taken_event_leaves :
  assert property (taken_event_leaves)
  else $error("ASSERTION FAILED: taken event still held");
  a_overrun_only_when_full :
  assert property (overrun_only_when_full)
  else $error("ASSERTION FAILED: event dropped with a free slot");
  a_visit_every_four :
  assert property (visit_every_four)
  else $error("ASSERTION FAILED: channel visit skipped or repeated");
  a_writeback_of_visit :
  assert property (writeback_of_visit)
  else $error("ASSERTION FAILED: visit without write-back");
  a_writeback_only_after_visit :
  assert property (writeback_only_after_visit)
  else $error("ASSERTION FAILED: write-back without visit");
  a_restart_clears :
  assert property (restart_clears)
  else $error("ASSERTION FAILED: restart left channel state");
  a_alarm_with_cause :
  assert property (alarm_with_cause)
  else $error("ASSERTION FAILED: alarm and causes disagree");
  a_open_needs_armed :
  assert property (open_needs_armed)
  else $error("ASSERTION FAILED: open interval on a channel without events");

endmodule

bind wtb_fresh_chan wtb_fresh_chk u_fresh_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .restart (restart),
    .seen    (seen),
    .accept  (accept),
    .take    (take),
    .wb_valid(wb_valid),
    .stale_q (stale_q),
    .slot_q  (slot_q),
    .state_q (state_q)
);

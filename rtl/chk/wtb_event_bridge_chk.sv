// Assertions of the sys-side fault event crossing
module wtb_event_bridge_chk (
    input logic clk_sys,
    input logic rst_sys_n,
    input logic clk_ref,
    input logic rst_ref_n,
    input logic request_toggle,
    input logic request_live,
    input logic acknowledged,
    input logic waiting,
    input logic pulse
);

  // One request in flight at a time
  property toggle_after_ack;
    @(posedge clk_sys) disable iff (!rst_sys_n) $past(
        rst_sys_n
    ) && request_toggle != $past(
        request_toggle
    ) |-> $past(
        acknowledged && request_live
    );
  endproperty

  // The live bit rises only on the acknowledge of the zero code and never falls outside reset
  property live_after_ack;
    @(posedge clk_sys) disable iff (!rst_sys_n) $past(
        rst_sys_n
    ) && request_live != $past(
        request_live
    ) |-> request_live && $past(
        acknowledged
    );
  endproperty

  // Nothing waits once the way is free
  property no_wait_when_free;
    @(posedge clk_sys) disable iff (!rst_sys_n) acknowledged && request_live && !waiting |=> !waiting;
  endproperty

  // Every event leaves clk_ref as a single-cycle pulse
  property pulse_one_cycle;
    @(posedge clk_ref) disable iff (!rst_ref_n) pulse |=> !pulse;
  endproperty

  assert property (toggle_after_ack)
  else $error("ASSERTION FAILED: fault event request toggled while one was in flight");
  assert property (live_after_ack)
  else $error("ASSERTION FAILED: fault event request live bit moved without an acknowledge");
  assert property (no_wait_when_free)
  else $error("ASSERTION FAILED: fault event waits although the crossing is free");
  assert property (pulse_one_cycle)
  else $error("ASSERTION FAILED: fault event pulse longer than one clk_ref cycle");

endmodule

bind wtb_event_bridge wtb_event_bridge_chk u_event_bridge_chk (
    .clk_sys       (clk_sys),
    .rst_sys_n     (rst_sys_n),
    .clk_ref       (clk_ref),
    .rst_ref_n     (rst_ref_n),
    .request_toggle(request_q.toggle),
    .request_live  (request_q.live),
    .acknowledged  (acknowledged),
    .waiting       (waiting_q),
    .pulse         (pulse)
);

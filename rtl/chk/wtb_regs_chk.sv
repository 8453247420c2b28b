// Assertions of the register unit
module wtb_regs_chk
  import wtb_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    // APB
    input reg_addr_t        paddr,
    input logic             psel,
    input logic             penable,
    input logic             pwrite,
    input logic      [31:0] pwdata,
    input logic      [ 3:0] pstrb,
    input logic      [ 2:0] pprot,
    input logic             pready,
    input logic             pslverr,
    // sets
    input cfg_t             shadow,
    input cfg_t             active,
    input cfg_t             lkg,
    input logic             active_we,
    input logic             active_from_lkg,
    input logic             lkg_we,
    input logic             commit_pending,
    input logic             tick,
    input logic             tick_cfg_load,
    input logic             tick_lkg_load,
    input logic             tick_lkg_update,
    input logic             commit_timeout_event,
    // crossings
    input logic             ref_in_reset,
    input logic             reg_req_tgl,
    input logic             reg_ack_sync,
    input reg_addr_t        reg_addr,
    input logic             reg_write,
    input logic      [31:0] reg_wdata,
    input logic      [ 3:0] reg_strb,
    input op_t              op,
    input logic             op_tgl
);

  // APB requester rules, checked on the inputs
  property setup_then_access;
    @(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable;
  endproperty

  property held_while_waiting;
    @(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> psel && penable && $stable(
        paddr
    ) && $stable(
        pwrite
    ) && $stable(
        pwdata
    ) && $stable(
        pstrb
    ) && $stable(
        pprot
    );
  endproperty

  assert property (setup_then_access)
  else $error("ASSERTION FAILED: APB setup phase not followed by an access phase");
  assert property (held_while_waiting)
  else $error("ASSERTION FAILED: APB signals changed while PREADY was low");

  // Completer outputs
  property idle_in_reset;
    @(posedge clk) !rst_n |-> !pready && !pslverr;
  endproperty

  property error_only_with_ready;
    @(posedge clk) disable iff (!rst_n) pslverr |-> pready && psel && penable;
  endproperty

  assert property (idle_in_reset)
  else $error("ASSERTION FAILED: PREADY or PSLVERR high while clk_sys is in reset");
  assert property (error_only_with_ready)
  else $error("ASSERTION FAILED: PSLVERR outside a completing access phase");

  // The active set changes only whole, and only on an observed load tick or a timeout
  property active_only_on_load;
    @(posedge clk) disable iff (!rst_n) !active_we |=> $stable(
        active
    );
  endproperty

  property load_has_cause;
    @(posedge clk) disable iff (!rst_n) active_we |->
        (tick && (tick_cfg_load || tick_lkg_load)) || commit_timeout_event;
  endproperty

  property commit_load_whole;
    @(posedge clk) disable iff (!rst_n) active_we && !active_from_lkg |=> active == $past(
        shadow
    );
  endproperty

  property rollback_load_whole;
    @(posedge clk) disable iff (!rst_n) active_we && active_from_lkg |=> active == $past(
        lkg
    );
  endproperty

  property lkg_only_on_update;
    @(posedge clk) disable iff (!rst_n) !lkg_we |=> $stable(
        lkg
    );
  endproperty

  property lkg_update_has_cause;
    @(posedge clk) disable iff (!rst_n) lkg_we |-> tick && tick_lkg_update;
  endproperty

  property shadow_frozen;
    @(posedge clk) disable iff (!rst_n) commit_pending |=> !commit_pending || $stable(
        shadow
    );
  endproperty

  assert property (active_only_on_load)
  else $error("ASSERTION FAILED: sys active set changed without a load");
  assert property (load_has_cause)
  else $error("ASSERTION FAILED: sys active set loaded without a commit, rollback or timeout");
  assert property (commit_load_whole)
  else $error("ASSERTION FAILED: sys active set differs from the shadow after a commit");
  assert property (rollback_load_whole)
  else $error("ASSERTION FAILED: sys active set differs from LKG after a rollback");
  assert property (lkg_only_on_update)
  else $error("ASSERTION FAILED: sys LKG set changed without an update");
  assert property (lkg_update_has_cause)
  else $error("ASSERTION FAILED: sys LKG set written without an lkg_update tick");
  assert property (shadow_frozen)
  else $error("ASSERTION FAILED: shadow set changed while a commit was pending");

  // Ref window request and answer
  property request_waits_for_answer;
    @(posedge clk) disable iff (!rst_n) reg_req_tgl != $past(
        reg_req_tgl
    ) && !$past(
        ref_in_reset
    ) |-> $past(
        reg_ack_sync == reg_req_tgl
    );
  endproperty

  property request_fields_held;
    @(posedge clk) disable iff (!rst_n) $stable(
        reg_req_tgl
    ) |-> $stable(
        reg_addr
    ) && $stable(
        reg_write
    ) && $stable(
        reg_wdata
    ) && $stable(
        reg_strb
    );
  endproperty

  property op_held;
    @(posedge clk) disable iff (!rst_n) $stable(
        op_tgl
    ) |-> $stable(
        op
    );
  endproperty

  assert property (request_waits_for_answer)
  else $error("ASSERTION FAILED: ref window request toggled with one outstanding");
  assert property (request_fields_held)
  else $error("ASSERTION FAILED: ref window request fields changed without a toggle");
  assert property (op_held)
  else $error("ASSERTION FAILED: timebase operation changed without a toggle");

endmodule

bind wtb_regs wtb_regs_chk u_regs_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .paddr               (apb.paddr),
    .psel                (apb.psel),
    .penable             (apb.penable),
    .pwrite              (apb.pwrite),
    .pwdata              (apb.pwdata),
    .pstrb               (apb.pstrb),
    .pprot               (apb.pprot),
    .pready              (pready),
    .pslverr             (pslverr),
    .shadow              (xfer.shadow),
    .active              (cfg.active),
    .lkg                 (xfer.lkg),
    .active_we           (active_we),
    .active_from_lkg     (active_from_lkg),
    .lkg_we              (lkg_we),
    .commit_pending      (commit_pending),
    .tick                (ticks.tick),
    .tick_cfg_load       (ticks.bundle.cfg_load),
    .tick_lkg_load       (ticks.bundle.lkg_load),
    .tick_lkg_update     (ticks.bundle.lkg_update),
    .commit_timeout_event(commit_timeout_event),
    .ref_in_reset        (ticks.ref_in_reset),
    .reg_req_tgl         (xfer.reg_req_tgl),
    .reg_ack_sync        (u_ref_access.ack_sync),
    .reg_addr            (xfer.reg_addr),
    .reg_write           (xfer.reg_write),
    .reg_wdata           (xfer.reg_wdata),
    .reg_strb            (xfer.reg_strb),
    .op                  (xfer.op),
    .op_tgl              (xfer.op_tgl)
);

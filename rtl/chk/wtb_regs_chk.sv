// Assertions of the register unit
module wtb_regs_chk
  import wtb_pkg::*;
#(
    parameter bit EN_FRESH    = 1'b1,
    parameter bit EN_SELFTEST = 1'b1,
    parameter bit EN_NET      = 1'b1
) (
    input logic                         clk,
    input logic                         rst_n,
    // APB
    input reg_addr_t                    paddr,
    input logic                         psel,
    input logic                         penable,
    input logic                         pwrite,
    input logic           [       31:0] pwdata,
    input logic           [        3:0] pstrb,
    input logic           [        2:0] pprot,
    input logic                         pready,
    input logic                         pslverr,
    input logic           [       31:0] prdata,
    // other outputs, for their reset values
    input logic                         sys_irq,
    input logic                         lost_ref,
    input logic                         lost_ref_clear,
    input logic                         manual_to_secondary,
    input logic                         manual_to_primary,
    input logic                         fault_access,
    input logic                         fault_reg_integrity,
    input logic           [FRESH_N-1:0] heartbeat,
    input logic                         cfg_load,
    input logic                         commit_tgl,
    // validation
    input commit_status_e               check_code,
    input logic                         check_ready,
    input logic                         zero_step,
    input logic                         commit_decision,
    // sets
    input cfg_t                         shadow,
    input cfg_t                         active,
    input cfg_t                         lkg,
    input logic                         active_we,
    input logic                         active_from_lkg,
    input logic                         lkg_we,
    input logic                         commit_pending,
    input logic                         tick,
    input logic                         tick_cfg_load,
    input logic                         tick_lkg_load,
    input logic                         tick_lkg_update,
    input logic                         commit_timeout_event,
    // crossings
    input logic                         ref_in_reset,
    input logic                         reg_req_tgl,
    input logic                         reg_req_live,
    input logic                         reg_answered,
    input reg_addr_t                    reg_addr,
    input logic                         reg_write,
    input logic           [       31:0] reg_wdata,
    input logic           [        3:0] reg_strb,
    input op_t                          op,
    input logic                         op_tgl,
    input logic                         op_in_flight,
    input logic                         op_apply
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

  // An access phase follows its setup phase or a waited cycle of itself. One left over after
  // PREADY would be decoded as a new transfer, the way one held over a reset is.
  property access_after_setup;
    @(posedge clk) disable iff (!rst_n) psel && penable |-> $past(
        !rst_n
    ) || $past(
        psel && !penable
    ) || $past(
        psel && penable && !pready
    );
  endproperty

  assert property (setup_then_access)
  else $error("ASSERTION FAILED: APB setup phase not followed by an access phase");
  assert property (access_after_setup)
  else $error("ASSERTION FAILED: APB access phase without a setup phase");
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

  // The response is registered from the setup phase, so it relies on the requester rules above
  property ready_only_in_access;
    @(posedge clk) disable iff (!rst_n) pready |-> psel && penable;
  endproperty

  assert property (ready_only_in_access)
  else $error("ASSERTION FAILED: PREADY high outside an access phase");

  // From the first edge of a reset on, every output holds its reset value. The minimal build
  // stores no freshness, self-test or network words. The antecedent spans two real edges,
  // because $past before the first edge gives the start value, which need not be a reset.
  function automatic cfg_t reset_set();
    cfg_t c;
    c = cfg_reset();
    if (!EN_FRESH) c.fresh = '0;
    if (!EN_SELFTEST) {c.selftest_en, c.selftest_period} = '0;
    if (!EN_NET) begin
      {c.net_enable, c.net_rearm, c.net_latency, c.net_phase_leak} = '0;
      {c.net_fast_on, c.net_fast_off, c.net_slow_on, c.net_slow_off, c.net_phase_on} = '0;
      c.net_phase_off = '0;
    end
    return c;
  endfunction

  property outputs_reset;
    @(posedge clk) !rst_n ##1 !rst_n |-> prdata == '0 && !sys_irq && !lost_ref_clear &&
        !manual_to_secondary && !manual_to_primary && !fault_access && !fault_reg_integrity && heartbeat == '0 &&
        !cfg_load && !commit_tgl && !reg_req_tgl && !op_tgl && active == reset_set() &&
        lkg == reset_set() && shadow == reset_set();
  endproperty

  assert property (outputs_reset)
  else $error("ASSERTION FAILED: register unit output away from its reset value in reset");

  // SYS_FAULT bit 0 and STATUS bit 7 both return the lost flag of the setup phase
  property lost_flag_read(reg_addr_t addr, int unsigned index);
    @(posedge clk) disable iff (!rst_n) $past(
        psel && !penable && !pwrite && paddr == addr
    ) && pready && !pslverr |-> prdata[index] == $past(
        lost_ref
    );
  endproperty

  assert property (lost_flag_read(R_SYS_FAULT, 0))
  else $error("ASSERTION FAILED: SYS_FAULT bit 0 read differs from the clk_ref lost flag");
  assert property (lost_flag_read(R_STATUS, 7))
  else $error("ASSERTION FAILED: STATUS bit 7 read differs from the clk_ref lost flag");

  // Reference validation with a plain product for the slew step rule, one cycle behind the shadow
  function automatic commit_status_e ref_check(cfg_t c);
    logic [INC_W+SLEW_RATE_W-1:0] product;
    logic bad_thresh;
    logic bad_nofm;
    logic bad_fresh;
    product = (INC_W + SLEW_RATE_W)'(c.pri_inc) * (INC_W + SLEW_RATE_W)'(c.slew_rate);
    bad_thresh = c.xc_band == 0 || c.fo_lockout == 0 || c.grace_slots == 0 || c.err_period < 2;
    if (EN_SELFTEST && c.selftest_en && c.selftest_period == 0) bad_thresh = 1'b1;
    if (EN_NET && !(c.net_fast_off < c.net_fast_on && c.net_slow_off < c.net_slow_on &&
                    c.net_phase_off < c.net_phase_on))
      bad_thresh = 1'b1;
    bad_nofm = 1'b0;
    for (int unsigned k = 0; k < 4; k++) begin
      logic [NOFM_W-1:0] n;
      logic [NOFM_W-1:0] m;
      logic [ THR_W-1:0] on;
      logic [ THR_W-1:0] off;
      case (k)
        0: {n, m, on, off} = {c.det_fast_n, c.det_fast_m, c.det_fast_on, c.det_fast_off};
        1: {n, m, on, off} = {c.det_slow_n, c.det_slow_m, c.det_slow_on, c.det_slow_off};
        2: {n, m, on, off} = {c.det_phase_n, c.det_phase_m, c.det_phase_on, c.det_phase_off};
        default: {n, m, on, off} = {c.xc_n, c.xc_m, 16'd1, 16'd0};
      endcase
      if (n == 0 || n > m || int'(m) > 8) bad_nofm = 1'b1;
      if (on == 0 || off >= on) bad_thresh = 1'b1;
    end
    bad_fresh = 1'b0;
    for (int unsigned ch = 0; ch < FRESH_N; ch++) begin
      if (c.fresh[ch].enable && (c.fresh[ch].min_interval >= c.fresh[ch].max_interval ||
                                 c.fresh[ch].crc_limit == 0))
        bad_fresh = 1'b1;
    end
    if (c.pri_inc < 40'h02_B000_0000 || c.pri_inc > 40'h02_E000_0000) return CS_BAD_INC;
    if (c.sec_inc < 40'h13_0000_0000 || c.sec_inc > 40'h15_0000_0000) return CS_BAD_INC;
    if (int'(c.det_fast_win) < 10 || int'(c.det_fast_win) > 16) return CS_BAD_WINDOW;
    if (int'(c.det_slow_win) < 10 || int'(c.det_slow_win) > 16) return CS_BAD_WINDOW;
    if (c.det_expect < 32'h1770_0000 || c.det_expect > 32'h2328_0000) return CS_BAD_WINDOW;
    if (bad_thresh) return CS_BAD_THRESH;
    if (bad_nofm) return CS_BAD_NOFM;
    if (c.slew_rate == 0 || int'(c.slew_rate) > 1048 || product < (1 << SLEW_RATE_SHIFT))
      return CS_BAD_SLEW;
    if (int'(c.lost_ref_limit) < 10 || int'(c.lost_ref_limit) > 24) return CS_BAD_LOST;
    if (EN_FRESH && bad_fresh) return CS_BAD_FRESH;
    if (c.servo_clamp == 0 || c.servo_clamp > 32'd85_899_345) return CS_BAD_SERVO;
    if (c.fault[F_BOTH_BAD].react.failover) return CS_BAD_REACT;
    return CS_OK;
  endfunction

  function automatic logic zero_product(cfg_t c);
    return (INC_W + SLEW_RATE_W)'(c.pri_inc) * (INC_W + SLEW_RATE_W)'(c.slew_rate) <
        (1 << SLEW_RATE_SHIFT);
  endfunction

  property validation_follows_shadow;
    @(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && check_ready |-> check_code == ref_check(
        $past(shadow)
    );
  endproperty

  // The slew step products are formed from the stored shadow, one cycle behind it
  property zero_step_follows_shadow;
    @(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> zero_step == zero_product(
        $past(shadow)
    );
  endproperty

  // A commit is judged only with a zero-step flag of the set it commits
  property decision_sees_fresh_step;
    @(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && commit_decision |-> $past(
        zero_step
    ) == zero_product(
        $past(shadow)
    );
  endproperty

  assert property (zero_step_follows_shadow)
  else $error("ASSERTION FAILED: zero slew step flag differs from the shadow product");
  assert property (validation_follows_shadow)
  else $error("ASSERTION FAILED: commit validation differs from the reference rules");
  assert property (decision_sees_fresh_step)
  else $error("ASSERTION FAILED: commit judged before the slew step rule caught up");
  assert property (error_only_with_ready)
  else $error("ASSERTION FAILED: PSLVERR outside a completing access phase");

  // No set in force gives fault 13 the failover reaction
  property no_both_bad_failover;
    @(posedge clk) disable iff (!rst_n) !active.fault[F_BOTH_BAD].react.failover &&
        !lkg.fault[F_BOTH_BAD].react.failover;
  endproperty

  assert property (no_both_bad_failover)
  else $error("ASSERTION FAILED: fault 13 has the failover reaction in the active or LKG set");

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
    @(posedge clk) disable iff (!rst_n) {reg_req_tgl, reg_req_live} != $past(
        {reg_req_tgl, reg_req_live}
    ) |-> $past(
        reg_answered
    );
  endproperty

  property request_fields_held;
    @(posedge clk) disable iff (!rst_n) $stable(
        {reg_req_tgl, reg_req_live}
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

  // The operation changes only when it is accepted, and never while the toggle of a sent
  // operation waits for clk_ref. After the clk_sys reset an accepted operation may wait for
  // its toggle, which then flips with the operation already in place.
  property op_held;
    @(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $changed(
        op
    ) |-> !$past(
        op_in_flight
    );
  endproperty

  property op_tgl_with_flight;
    @(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $changed(
        op_tgl
    ) |-> op_in_flight || $past(
        op_in_flight
    ) || ref_in_reset || $past(
        ref_in_reset
    );
  endproperty

  // The primary takes an operation only at an observed tick
  property op_apply_on_tick;
    @(posedge clk) disable iff (!rst_n) op_apply |-> tick;
  endproperty

  assert property (request_waits_for_answer)
  else $error("ASSERTION FAILED: ref window request toggled with one outstanding");
  assert property (request_fields_held)
  else $error("ASSERTION FAILED: ref window request fields changed without a toggle");
  assert property (op_held)
  else $error("ASSERTION FAILED: timebase operation changed while its toggle waits");
  assert property (op_tgl_with_flight)
  else $error("ASSERTION FAILED: operation toggle moved without a sent operation");
  assert property (op_apply_on_tick)
  else $error("ASSERTION FAILED: operation applied outside an observed tick");

endmodule

bind wtb_regs wtb_regs_chk #(
    .EN_FRESH   (EN_FRESH),
    .EN_SELFTEST(EN_SELFTEST),
    .EN_NET     (EN_NET)
) u_regs_chk (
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
    .prdata              (apb.prdata),
    .sys_irq             (sys_irq),
    .lost_ref            (lost_ref),
    .lost_ref_clear      (lost_ref_clear),
    .manual_to_secondary (manual_to_secondary),
    .manual_to_primary   (manual_to_primary),
    .fault_access        (fault_access),
    .fault_reg_integrity (fault_reg_integrity),
    .heartbeat           (heartbeat),
    .cfg_load            (cfg.load),
    .commit_tgl          (xfer.commit_tgl),
    .check_code          (check_code),
    .check_ready         (check_ready),
    .zero_step           (u_sets.zero_step),
    .commit_decision     (commit_start || commit_refuse),
    .shadow              (xfer.shadow),
    .active              (cfg.active),
    .lkg                 (xfer.lkg),
    .active_we           (active_we),
    .active_from_lkg     (active_from_lkg),
    .lkg_we              (lkg_we),
    .commit_pending      (commit_pending),
    .tick                (ticks.tick),
    .tick_cfg_load       (ticks.bundle.load_kind.cfg_load),
    .tick_lkg_load       (ticks.bundle.load_kind.lkg_load),
    .tick_lkg_update     (ticks.bundle.load_kind.lkg_update),
    .commit_timeout_event(commit_timeout_event),
    .ref_in_reset        (ticks.ref_in_reset),
    .reg_req_tgl         (xfer.reg_req_tgl),
    .reg_req_live        (xfer.reg_req_live),
    .reg_answered        (u_ref_access.answered),
    .reg_addr            (xfer.reg_addr),
    .reg_write           (xfer.reg_write),
    .reg_wdata           (xfer.reg_wdata),
    .reg_strb            (xfer.reg_strb),
    .op                  (xfer.op),
    .op_tgl              (xfer.op_tgl),
    .op_in_flight        (u_op.sent_q && u_op.armed_q),
    .op_apply            (op_apply)
);

// Assertions of the clk_ref configuration copy and ref register window
module wtb_cfg_ref_chk
  import wtb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t copy,
    input logic copy_load,
    input cfg_t shadow,
    input cfg_t active,
    input cfg_t lkg,
    input logic load_we,
    input logic do_commit,
    input logic do_rollback,
    input logic do_reload,
    input logic refresh,
    input logic sys_reset_start,
    input logic sys_in_reset,
    input logic slot_next,
    input logic cfg_load,
    input logic lkg_load,
    input logic lkg_update,
    input logic req_due,
    input logic [1:0] ack_code,
    input logic [31:0] ack_rdata,
    input logic ack_err
);

  // The copy changes only whole, from one source, at a slot boundary or by a reload after a clk_ref
  // reset or stall or at a clk_sys reset
  property copy_only_on_load;
    @(posedge clk) disable iff (!rst_n) !load_we |=> $stable(
        copy
    );
  endproperty

  property load_at_boundary;
    @(posedge clk) disable iff (!rst_n) load_we && !refresh && !sys_reset_start |-> slot_next;
  endproperty

  property refresh_loads;
    @(posedge clk) disable iff (!rst_n) refresh |-> load_we;
  endproperty

  property sys_reset_loads;
    @(posedge clk) disable iff (!rst_n) sys_reset_start |-> do_reload;
  endproperty

  property commit_from_shadow;
    @(posedge clk) disable iff (!rst_n) do_commit |=> copy == $past(
        shadow
    );
  endproperty

  property rollback_from_lkg;
    @(posedge clk) disable iff (!rst_n) do_rollback |=> copy == $past(
        lkg
    );
  endproperty

  property reload_from_active;
    @(posedge clk) disable iff (!rst_n) do_reload |=> copy == $past(
        active
    );
  endproperty

  property load_pulse_follows;
    @(posedge clk) disable iff (!rst_n) load_we |=> copy_load;
  endproperty

  property one_load_kind;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        {do_commit, do_rollback, do_reload}
    );
  endproperty

  property bundle_flags_at_boundary;
    @(posedge clk) disable iff (!rst_n) cfg_load || lkg_load || lkg_update |-> slot_next;
  endproperty

  property rollback_alone;
    @(posedge clk) disable iff (!rst_n) lkg_load |-> !cfg_load && !lkg_update;
  endproperty

  property quiet_in_sys_reset;
    @(posedge clk) disable iff (!rst_n) sys_in_reset |-> !cfg_load && !lkg_load && !lkg_update;
  endproperty

  assert property (copy_only_on_load)
  else $error("ASSERTION FAILED: ref configuration copy changed without a load");
  assert property (load_at_boundary)
  else $error("ASSERTION FAILED: ref configuration copy loaded off a slot boundary");
  assert property (refresh_loads)
  else $error("ASSERTION FAILED: ref configuration copy not reloaded after a reset or stall");
  assert property (sys_reset_loads)
  else $error("ASSERTION FAILED: ref configuration copy not reloaded at a clk_sys reset");
  assert property (commit_from_shadow)
  else $error("ASSERTION FAILED: ref copy differs from the shadow bus after a commit");
  assert property (rollback_from_lkg)
  else $error("ASSERTION FAILED: ref copy differs from the LKG bus after a rollback");
  assert property (reload_from_active)
  else $error("ASSERTION FAILED: ref copy differs from the active bus after a reload");
  assert property (load_pulse_follows)
  else $error("ASSERTION FAILED: ref cfg load pulse missing after a load");
  assert property (one_load_kind)
  else $error("ASSERTION FAILED: more than one ref load source selected");
  assert property (bundle_flags_at_boundary)
  else $error("ASSERTION FAILED: bundle load flag off a slot boundary");
  assert property (rollback_alone)
  else $error("ASSERTION FAILED: rollback presented together with a commit or LKG update");
  assert property (quiet_in_sys_reset)
  else $error("ASSERTION FAILED: bundle load flag while clk_ref sees the clk_sys reset");

  // Window answers move only for a taken request
  property ack_only_when_due;
    @(posedge clk) disable iff (!rst_n) ack_code != $past(
        ack_code
    ) |-> $past(
        req_due
    );
  endproperty

  property answer_held;
    @(posedge clk) disable iff (!rst_n) $stable(
        ack_code
    ) |-> $stable(
        ack_rdata
    ) && $stable(
        ack_err
    );
  endproperty

  assert property (ack_only_when_due)
  else $error("ASSERTION FAILED: ref window ack moved without a request");
  assert property (answer_held)
  else $error("ASSERTION FAILED: ref window answer changed without an ack");

endmodule

bind wtb_cfg_ref wtb_cfg_ref_chk u_cfg_ref_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .copy           (cfg.active),
    .copy_load      (cfg.load),
    .shadow         (xfer.shadow),
    .active         (xfer.active),
    .lkg            (xfer.lkg),
    .load_we        (load_we),
    .do_commit      (do_commit),
    .do_rollback    (do_rollback),
    .do_reload      (do_reload),
    .refresh        (refresh),
    .sys_reset_start(sys_reset_start),
    .sys_in_reset   (snap.sys_in_reset),
    .slot_next      (slot_next),
    .cfg_load       (cfg_load),
    .lkg_load       (lkg_load),
    .lkg_update     (lkg_update),
    .req_due        (u_window.take),
    .ack_code       ({xfer.reg_ack_tgl, xfer.reg_ack_live}),
    .ack_rdata      (xfer.reg_rdata),
    .ack_err        (xfer.reg_err)
);

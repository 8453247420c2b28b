// clk_ref copy of the active configuration set and the ref register window
//
// The copy takes a commit from the frozen shadow bus and a rollback from the LKG bus at a slot
// boundary, announced in that tick's bundle with a load generation that clk_sys returns once it
// has copied its own sets. A commit starts a grace period of grace_slots slots that ends in an
// LKG update or, on a confirmed cfg_sensitive fault, in a rollback at the next boundary. The
// active bus is reloaded on the first edge out of reset, when the first snapshot after a clk_ref
// stall arrives, and in the first cycle that sees a clk_sys reset and at the boundary after it,
// so clk_ref never judges a pair or a slot with a set that clk_sys no longer holds.
module wtb_cfg_ref
  import wtb_pkg::*;
#(
    parameter bit EN_NET = 1'b1
) (
    input  logic                clk,
    input  logic                rst_n,
           wtb_xfer_if.ref_side xfer,
           wtb_cfg_if.src       cfg,
           wtb_snap_if.sink     snap,
           wtb_ref_stat_if.regs stat,
    // slot boundary on the next edge, from the secondary timer
    input  logic                slot_next,
    // one pulse per confirmed fault, from the fault unit
    input  fault_vec_t          fault_confirm,
    // bundle fields of the next tick
    output logic                cfg_load,
    output logic                lkg_load,
    output logic                lkg_update,
    output logic                load_gen,
    output load_kind_t          load_kind,
    // fault levels
    output logic                fault_rollback,
    output logic                fault_reg_integrity,
    // the copy was reloaded after a clk_ref reset or stall
    output logic                set_reload
);

  // Without the network input its fields of the copy are constant zero, as in the clk_sys sets
  function automatic cfg_t net_fields();
    cfg_t c;
    c = '0;
    {c.net_enable, c.net_rearm, c.net_latency, c.net_phase_leak} = '1;
    {c.net_fast_on, c.net_fast_off, c.net_slow_on, c.net_slow_off} = '1;
    {c.net_phase_on, c.net_phase_off} = '1;
    return c;
  endfunction

  localparam cfg_t COPY_MASK = EN_NET ? '1 : ~net_fields();
  localparam cfg_t RESET_SET = cfg_reset() & COPY_MASK;
  localparam int unsigned GRACE_W = $bits(RESET_SET.grace_slots);

  // Commit request, compared as a level against the last one loaded
  logic commit_sync;
  logic commit_seen_q;
  logic commit_due;

  wtb_sync #(
      .WIDTH(1)
  ) u_commit_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (xfer.commit_tgl),
      .q    (commit_sync)
  );

  assign commit_due = commit_sync != commit_seen_q && !snap.sys_in_reset;

  // Load generation returned by clk_sys. Nothing is announced while clk_ref sees its reset.
  logic       load_ack_sync;
  logic       load_gen_q;
  load_kind_t load_kind_q;
  logic       load_free;

  wtb_sync #(
      .WIDTH(1)
  ) u_load_ack_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (xfer.load_ack),
      .q    (load_ack_sync)
  );

  assign load_free = load_ack_sync == load_gen_q && !snap.sys_in_reset;

  // Grace and rollback
  logic                     grace_active_q;
  logic       [GRACE_W-1:0] grace_left_q;
  logic                     rollback_req_q;
  logic                     rollback_level_q;
  logic                     load_q;
  fault_vec_t               sensitive;
  logic                     counted_confirm;

  always_comb begin
    for (int unsigned id = 0; id < FAULT_N; id++) begin
      sensitive[id] = cfg.active.fault[id].cfg_sensitive;
    end
  end

  // A confirmation in the first cycle of a new set was judged by the old one
  assign counted_confirm = grace_active_q && !load_q && |(fault_confirm & sensitive);

  // Decisions at the next slot boundary. A commit or rollback there also stands in for a reload at
  // the same edge, because clk_sys takes the same set at that tick.
  logic do_rollback;
  logic do_commit;
  logic do_reload;
  logic grace_end;
  logic announce;
  logic load_we;
  cfg_t load_set;

  assign do_rollback = slot_next && (rollback_req_q || counted_confirm) && load_free;
  assign do_commit = slot_next && commit_due && !rollback_req_q && !counted_confirm && load_free;
  assign grace_end = slot_next && grace_active_q && grace_left_q <= GRACE_W'(1) && !counted_confirm &&
      load_free;
  assign announce = do_rollback || do_commit || grace_end;

  // Source of the copy
  always_comb begin
    if (do_rollback) begin
      load_set = xfer.lkg;
    end else if (do_commit) begin
      load_set = xfer.shadow;
    end else begin
      load_set = xfer.active;
    end
  end

  // Reloads of the active bus. The commit timeout may write that bus while clk_sys sees clk_ref in
  // reset or stalled. It stops within three clk_sys cycles of the reset pin rising, well before the
  // third clk_ref edge that takes the bus, and at the latest in the cycle that captures the first
  // snapshot after a stall, which reaches clk_ref two edges later.
  logic reset_reload_q;
  logic sys_reset_q;
  logic sys_reset_start;
  logic reload_due_q;
  logic refresh;

  // No load is presented while the copy is held in reset, so none is seen at the release edge
  assign refresh = (reset_reload_q && rst_n) || (snap.snap_valid && snap.snap.ref_lost);

  // The clk_sys sets take their reset values at the first clk_sys edge of the reset, well over a
  // clk_ref cycle before the edge that ends the first cycle seeing it, so we reload then. This is
  // no clk_ref restart and raises no set_reload. The reload at the next boundary catches a clk_sys
  // that was stopped when the reset began, whose sets reset only once it runs.
  assign sys_reset_start = snap.sys_in_reset && !sys_reset_q;

  assign do_reload = (refresh || sys_reset_start || (slot_next && reload_due_q)) && !do_commit &&
      !do_rollback;
  assign load_we = do_rollback || do_commit || do_reload;

  // The copy
  logic copy_mismatch;
  logic window_mismatch;
  logic integrity_q;

  wtb_cpl_reg #(
      .WIDTH      (CFG_W),
      .RESET_VALUE(RESET_SET),
      .USED       (COPY_MASK)
  ) u_copy (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (load_we),
      .d       (load_set),
      .q       (cfg.active),
      .mismatch(copy_mismatch)
  );

  // Announced loads. A sys reset restarts the generation with clk_sys.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_gen_q  <= 1'b0;
      load_kind_q <= '0;
    end else if (snap.sys_in_reset) begin
      load_gen_q  <= 1'b0;
      load_kind_q <= '0;
    end else begin
      load_gen_q  <= load_gen;
      load_kind_q <= load_kind;
    end
  end

  assign load_gen = load_gen_q ^ announce;
  assign load_kind = announce ?
      '{cfg_load: do_commit, lkg_load: do_rollback, lkg_update: grace_end}
      : load_kind_q;

  // Load sequencing
  logic set_reload_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_seen_q  <= 1'b0;
      reset_reload_q <= 1'b1;
      sys_reset_q    <= 1'b0;
      reload_due_q   <= 1'b0;
      load_q         <= 1'b0;
      set_reload_q   <= 1'b0;
    end else begin
      reset_reload_q <= 1'b0;
      sys_reset_q    <= snap.sys_in_reset;
      load_q         <= load_we;
      set_reload_q   <= do_reload && refresh;

      if (snap.sys_in_reset) begin
        commit_seen_q <= commit_sync;
      end else if (do_commit) begin
        commit_seen_q <= commit_sync;
      end

      if (snap.sys_in_reset) begin
        reload_due_q <= 1'b1;
      end else if (load_we) begin
        reload_due_q <= 1'b0;
      end
    end
  end

  // Grace period
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grace_active_q   <= 1'b0;
      grace_left_q     <= '0;
      rollback_req_q   <= 1'b0;
      rollback_level_q <= 1'b0;
    end else if (snap.sys_in_reset) begin
      grace_active_q   <= 1'b0;
      rollback_req_q   <= 1'b0;
      rollback_level_q <= 1'b0;
    end else begin
      if (do_commit) begin
        grace_active_q <= 1'b1;
        grace_left_q   <= xfer.shadow.grace_slots;
      end else if (do_rollback || counted_confirm || grace_end) begin
        grace_active_q <= 1'b0;
      end else if (slot_next && grace_active_q && grace_left_q > GRACE_W'(1)) begin
        grace_left_q <= grace_left_q - 1'b1;
      end

      // A confirmation in the last cycle of a slot rolls back at once, and the level then
      // stays up for the one cycle after the load so that fault 9 still sees it
      if (do_rollback) begin
        rollback_req_q <= 1'b0;
      end else if (counted_confirm) begin
        rollback_req_q <= 1'b1;
      end

      if (counted_confirm) begin
        rollback_level_q <= 1'b1;
      end else if (do_rollback || !rollback_req_q) begin
        rollback_level_q <= 1'b0;
      end
    end
  end

  // Ref register window
  wtb_ref_regs #(
      .EN_NET(EN_NET)
  ) u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_tgl        (xfer.reg_req_tgl),
      .req_live       (xfer.reg_req_live),
      .req_addr       (xfer.reg_addr),
      .req_write      (xfer.reg_write),
      .req_wdata      (xfer.reg_wdata),
      .req_strb       (xfer.reg_strb),
      .ack_tgl        (xfer.reg_ack_tgl),
      .ack_live       (xfer.reg_ack_live),
      .ack_rdata      (xfer.reg_rdata),
      .ack_err        (xfer.reg_err),
      .stat           (stat),
      .integrity_error(window_mismatch)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      integrity_q <= 1'b0;
    end else begin
      integrity_q <= copy_mismatch || window_mismatch;
    end
  end

  assign cfg.load = load_q;
  assign cfg_load = do_commit;
  assign lkg_load = do_rollback;
  assign lkg_update = grace_end;
  assign fault_rollback = rollback_level_q;
  assign fault_reg_integrity = integrity_q;
  assign set_reload = set_reload_q;

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{xfer.op, xfer.op_tgl, snap.snap_valid, snap.snap, snap.act_code,
                           snap.ref_gap, snap.sys_faults};

endmodule

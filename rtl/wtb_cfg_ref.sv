// clk_ref copy of the active configuration set and the ref register window
//
// The copy is loaded only on the edge where the tick counter reaches a slot boundary: from the
// frozen shadow bus for a commit, from the LKG bus for a rollback, and from the active bus after a
// reset or a clk_ref stall. Commits and rollbacks are announced in the tick bundle of that same
// boundary, so clk_sys copies its own sets on the same tick. After a commit a grace period of
// grace_slots slots runs, ending in an LKG update or, on a confirmed cfg_sensitive fault, in a
// rollback at the next boundary. Every announcement flips a load generation that clk_sys
// returns once it has applied the load, and the next announcement waits for it.
module wtb_cfg_ref
  import wtb_pkg::*;
(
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
    output logic                fault_reg_integrity
);

  localparam cfg_t RESET_SET = cfg_reset();
  localparam int unsigned GRACE_W = $bits(RESET_SET.grace_slots);

  // Commit request, compared as a level against the last one loaded
  logic commit_sync;
  logic commit_seen_q;
  logic commit_due;
  logic lost_ref_q;
  logic reload_due_q;

  wtb_sync #(
      .WIDTH(1)
  ) u_commit_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (xfer.commit_tgl),
      .q    (commit_sync)
  );

  assign commit_due = commit_sync != commit_seen_q && !snap.sys_in_reset;

  // Load generation returned by clk_sys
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

  assign load_free = load_ack_sync == load_gen_q;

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

  // Decisions at the next slot boundary
  logic do_rollback;
  logic do_commit;
  logic do_reload;
  logic grace_end;
  logic announce;
  logic load_we;
  cfg_t load_set;

  assign do_rollback = slot_next && (rollback_req_q || counted_confirm) && load_free;
  assign do_commit = slot_next && commit_due && !rollback_req_q && !counted_confirm && load_free;
  assign do_reload = slot_next && reload_due_q && !do_commit && !do_rollback;
  assign grace_end = slot_next && grace_active_q && grace_left_q <= GRACE_W'(1) && !counted_confirm &&
      load_free;
  assign announce = do_rollback || do_commit || grace_end;
  assign load_we = do_rollback || do_commit || do_reload;

  always_comb begin
    if (do_rollback) begin
      load_set = xfer.lkg;
    end else if (do_commit) begin
      load_set = xfer.shadow;
    end else begin
      load_set = xfer.active;
    end
  end

  // The copy
  logic copy_mismatch;
  logic window_mismatch;
  logic integrity_q;

  wtb_cpl_reg #(
      .WIDTH      (CFG_W),
      .RESET_VALUE(RESET_SET)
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
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_seen_q <= 1'b0;
      lost_ref_q    <= 1'b0;
      reload_due_q  <= 1'b1;
      load_q        <= 1'b0;
    end else begin
      lost_ref_q <= snap.sys_faults[F_LOST_REF];
      load_q     <= load_we;

      if (snap.sys_in_reset) begin
        commit_seen_q <= commit_sync;
      end else if (do_commit) begin
        commit_seen_q <= commit_sync;
      end

      if (snap.sys_in_reset || (snap.sys_faults[F_LOST_REF] && !lost_ref_q)) begin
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
  wtb_ref_regs u_window (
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

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{xfer.op, xfer.op_tgl, snap.snap_valid, snap.snap, snap.act_code,
                           snap.sys_faults};

endmodule

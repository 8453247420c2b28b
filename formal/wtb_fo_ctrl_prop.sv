// Proof harness of the failover controller: one source selected, the switch bound, no
// switch gap against a source that was never loaded, never onto a distrusted secondary, and no
// re-phase from a distrusted secondary
module wtb_fo_ctrl_prop
  import wtb_pkg::*;
#(
    localparam int unsigned SLOW_WIN_W = $bits(cfg_reset().det_slow_win),
    localparam int unsigned SWITCH_LIMIT = 11,
    localparam int unsigned TICK_SWITCH_LIMIT = 10
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    tick,
    input logic                    tick_skipped,
    input logic                    sys_stall,
    input logic                    ref_restarting,
    input logic                    snap_tick,
    input logic                    tick_valid,
    input logic                    tick_slot,
    input logic                    tick_sys_reload,
    input logic                    failover_req,
    input logic                    failover_req_other,
    input logic                    excursion_tgl,
    input logic                    sys_failover,
    input logic                    ref_down,
    input logic                    sec_distrusted,
    input logic                    pri_blamed,
    input logic                    manual_to_secondary,
    input logic                    manual_to_primary,
    input logic                    cfg_sel_secondary,
    input logic [FO_LOCKOUT_W-1:0] lockout_slots,
    input logic [  SLOW_WIN_W-1:0] slow_win,
    input logic                    pri_valid,
    input logic                    secondary_valid,
    input logic                    corr_next
);

  localparam logic [1:0] SELECT_PRIMARY = 2'b01;
  localparam logic [1:0] SELECT_SECONDARY = 2'b10;

  logic [1:0] select;
  logic       switch_to_secondary;
  logic       clear_offset;
  logic       stale;
  logic       holdover;
  logic       lockout;
  logic       restart_tgl;

  wtb_fo_ctrl u_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .tick               (tick),
      .tick_skipped       (tick_skipped),
      .sys_stall          (sys_stall),
      .ref_restarting     (ref_restarting),
      .snap_tick          (snap_tick),
      .tick_valid         (tick_valid),
      .tick_slot          (tick_slot),
      .tick_sys_reload    (tick_sys_reload),
      .failover_req       (failover_req),
      .failover_req_other (failover_req_other),
      .excursion_tgl      (excursion_tgl),
      .sys_failover       (sys_failover),
      .ref_down           (ref_down),
      .sec_distrusted     (sec_distrusted),
      .pri_blamed         (pri_blamed),
      .manual_to_secondary(manual_to_secondary),
      .manual_to_primary  (manual_to_primary),
      .cfg_sel_secondary  (cfg_sel_secondary),
      .lockout_slots      (lockout_slots),
      .slow_win           (slow_win),
      .pri_valid          (pri_valid),
      .secondary_valid    (secondary_valid),
      .corr_next          (corr_next),
      .select             (select),
      .switch_to_secondary(switch_to_secondary),
      .switch_to_primary  (),
      .clear_offset       (clear_offset),
      .reloading          (),
      .stale              (stale),
      .reload_req         (),
      .restart_tgl        (restart_tgl),
      .span               (),
      .holdover           (holdover),
      .lockout            (lockout),
      .both_bad           (),
      .state_out          ()
  );

  // The proof starts in reset
  logic started_q;

  wtb_prop_start u_start (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started_q)
  );

  // Distrust, live or held over a clk_ref outage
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

  // The cycle before
  logic       distrust_q;
  logic [1:0] select_q;
  logic       restart_q;

  always_ff @(posedge clk) begin
    distrust_q <= rst_n && distrust;
    select_q   <= select;
    restart_q  <= restart_tgl;
  end

  // Cycles a held clk_sys fault with failover has waited on the primary, counted while
  // the secondary is trusted
  logic [3:0] waited_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !sys_failover || distrust || select != SELECT_PRIMARY) begin
      waited_q <= '0;
    end else if (waited_q != '1) begin
      waited_q <= waited_q + 1'b1;
    end
  end

  // Cycles since an observed tick whose bundle carries the failover request, on the primary,
  // counted from ticks seen while clk_ref is up
  logic [3:0] since_tick_q;

  always_ff @(posedge clk) begin
    if (!rst_n || distrust || select != SELECT_PRIMARY) begin
      since_tick_q <= '0;
    end else if (since_tick_q != '0 && since_tick_q != '1) begin
      since_tick_q <= since_tick_q + 1'b1;
    end else if (tick && tick_valid && failover_req && !ref_down) begin
      since_tick_q <= 4'd1;
    end
  end

  // Sources seen valid since reset. Only a loaded interpolator can be valid.
  logic primary_seen_q;
  logic secondary_seen_q;

  wtb_prop_seen #(
      .WIDTH(2)
  ) u_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .level({pri_valid, secondary_valid}),
      .seen ({primary_seen_q, secondary_seen_q})
  );

  // Properties, each one expression per clock
  always_ff @(posedge clk) begin
    if (started_q) begin
      // exactly one source drives the output, in reset too
      assert (select == SELECT_PRIMARY || select == SELECT_SECONDARY);
      // holdover and lockout run on the secondary
      if (rst_n) assert (!(holdover || lockout) || select == SELECT_SECONDARY);
      // a held clk_sys fault with failover moves the select within the bound
      if (rst_n) assert (waited_q <= SWITCH_LIMIT);
      // and so does the request of the fault unit
      if (rst_n) assert (since_tick_q <= TICK_SWITCH_LIMIT);
      // the switch gap is taken up only against a loaded interpolator
      if (rst_n) assert (!switch_to_secondary || secondary_seen_q);
      // and until then the output is held invalid
      if (rst_n) assert (select != SELECT_SECONDARY || secondary_seen_q || stale);
      // a switch from a primary never valid clears the offset
      if (rst_n) assert (!switch_to_secondary || primary_seen_q || clear_offset);
      // no path moves the select onto a distrusted secondary, held or live
      if (rst_n) assert (!(distrust_q && select_q == SELECT_PRIMARY) || select == SELECT_PRIMARY);
      // a re-phase never loads the primary from a distrusted secondary
      if (rst_n) assert (!(u_ctrl.rephase_now && distrust));
      // and the restart it sends to the cross-check shows none either
      if (rst_n) assert (!distrust_q || restart_tgl == restart_q);
    end
  end

endmodule

// Failover multiplexer: secondary interpolator, controller and output stage on clk_sys
module wtb_failover
  import wtb_pkg::*;
#(
    parameter bit EN_LOCKSTEP = 1'b0
) (
    input  logic            clk_sys,
    input  logic            rst_n,
           wtb_tick_if.sink tick_in,
           wtb_cfg_if.dst   cfg,
    input  time_t           pri_time,
    input  logic            pri_valid,
    input  logic            lost_ref,
    input  logic            sys_lost,
    input  fault_vec_t      sys_faults,
    input  logic            failover_req_other,
    input  logic            excursion_tgl,
    input  logic            manual_to_secondary,
    input  logic            manual_to_primary,
    output time_t           tb_time,
    output logic            tb_valid,
    output tb_status_t      tb_status,
    output time_t           src_time,
    output logic            src_stale,
    output logic            on_secondary,
    output logic            span,
    output logic            reload_req,
    output logic            xc_restart_tgl,
    output logic            monotonic_fault,
    output logic            both_bad,
    output logic            lockstep_mismatch
);

  localparam int unsigned SEL_SECONDARY = 1;
  localparam int unsigned STEP_W = 32;
  localparam int unsigned RESTART_HOLD = 16;
  localparam int unsigned RESTART_HOLD_W = $clog2(RESTART_HOLD + 1);

  // Sys-side faults that fail over without the round trip through clk_ref
  fault_vec_t failover_mask;
  logic       sys_failover_q;

  always_comb begin
    for (int unsigned i = 0; i < FAULT_N; i++) begin
      failover_mask[i] = SYS_FAULT_MASK[i] && cfg.active.fault[i].enable &&
          cfg.active.fault[i].react.failover;
    end
  end

  always_ff @(posedge clk_sys) begin
    if (!rst_n) begin
      sys_failover_q <= 1'b0;
    end else begin
      sys_failover_q <= |(sys_faults & failover_mask);
    end
  end

  // Slew step
  logic [STEP_W-1:0] step;

  wtb_slew_step u_slew_step (
      .clk  (clk_sys),
      .rst_n(rst_n),
      .inc  (cfg.active.pri_inc),
      .rate (cfg.active.slew_rate),
      .step (step)
  );

  // Secondary interpolator
  time_t              int_time;
  logic               int_loaded;
  logic               int_full;
  logic               int_corr_apply;
  logic               int_corr_next;
  logic signed [31:0] int_corr;

  wtb_interp u_interp (
      .clk            (clk_sys),
      .rst_n          (rst_n),
      .tick           (tick_in.tick),
      .sec_valid      (tick_in.bundle.valid),
      .sec_time       (tick_in.bundle.sec_time),
      .sec_next       (tick_in.bundle.sec_next),
      .hold_corr_valid(tick_in.bundle.hold_corr_valid),
      .hold_corr_new  (tick_in.hold_corr_new),
      .hold_corr      (tick_in.bundle.hold_corr),
      .inc            (cfg.active.pri_inc),
      .latency        (cfg.active.xc_latency),
      .value          (int_time),
      .loaded         (int_loaded),
      .full_step      (int_full),
      .corr_apply     (int_corr_apply),
      .corr_next      (int_corr_next),
      .corr           (int_corr)
  );

  // Controller
  logic [           1:0] select;
  logic                  switch_to_secondary;
  logic                  switch_to_primary;
  logic                  clear_offset;
  logic                  reloading;
  logic                  stale;
  logic                  holdover;
  logic                  lockout;
  logic                  ref_down;
  logic                  secondary_valid;
  logic                  snap_tick;
  logic [FO_STATE_W-1:0] ctrl_state;

  assign ref_down        = lost_ref || tick_in.ref_in_reset;
  assign secondary_valid = int_loaded && tick_in.bundle.valid;
  assign snap_tick       = tick_in.tick && (tick_in.tick_num[SNAP_TICKS_LOG2-1:0] == '0);

  // A clk_ref reset returns the tick count to zero, and clk_sys observes that as a tick
  // that jumped. The primary has lost nothing there, so we do not pass it on as skipped.
  // A short reset can end before its zero count arrives, hence the flag up to the first
  // tick after the reset.
  logic ref_restart_q;
  logic ref_restarting;
  logic tick_skipped;

  always_ff @(posedge clk_sys) begin
    if (!rst_n) begin
      ref_restart_q <= 1'b0;
    end else if (tick_in.ref_in_reset) begin
      ref_restart_q <= 1'b1;
    end else if (tick_in.tick) begin
      ref_restart_q <= 1'b0;
    end
  end

  assign ref_restarting = tick_in.ref_in_reset || ref_restart_q;
  assign tick_skipped   = tick_in.skipped && !(ref_restarting && (tick_in.tick_num == '0));

  wtb_fo_ctrl u_ctrl (
      .clk                (clk_sys),
      .rst_n              (rst_n),
      .tick               (tick_in.tick),
      .tick_skipped       (tick_skipped),
      .sys_stall          (tick_in.stall),
      .ref_restarting     (ref_restarting),
      .snap_tick          (snap_tick),
      .tick_valid         (tick_in.bundle.valid),
      .tick_slot          (tick_in.bundle.slot),
      .tick_sys_reload    (tick_in.bundle.sys_reload),
      .failover_req       (tick_in.bundle.failover_req),
      .failover_req_other (failover_req_other),
      .excursion_tgl      (excursion_tgl),
      .sys_failover       (sys_failover_q),
      .ref_down           (ref_down),
      .sec_distrusted     (tick_in.sec_distrusted_kept),
      .pri_blamed         (tick_in.pri_blamed_kept),
      .manual_to_secondary(manual_to_secondary),
      .manual_to_primary  (manual_to_primary),
      .cfg_sel_secondary  (cfg.active.fo_sel_secondary),
      .lockout_slots      (cfg.active.fo_lockout),
      .slow_win           (cfg.active.det_slow_win),
      .pri_valid          (pri_valid),
      .secondary_valid    (secondary_valid),
      .corr_next          (int_corr_next),
      .select             (select),
      .switch_to_secondary(switch_to_secondary),
      .switch_to_primary  (switch_to_primary),
      .clear_offset       (clear_offset),
      .reloading          (reloading),
      .stale              (stale),
      .reload_req         (reload_req),
      .restart_tgl        (xc_restart_tgl),
      .span               (span),
      .holdover           (holdover),
      .lockout            (lockout),
      .both_bad           (both_bad),
      .state_out          (ctrl_state)
  );

  // Lockstep copy of the controller
  if (EN_LOCKSTEP) begin : g_lockstep
    wtb_lockstep_sys u_lockstep_sys (
        .clk                     (clk_sys),
        .rst_n                   (rst_n),
        .tick                    (tick_in.tick),
        .tick_skipped            (tick_skipped),
        .sys_stall               (tick_in.stall),
        .ref_restarting          (ref_restarting),
        .snap_tick               (snap_tick),
        .tick_valid              (tick_in.bundle.valid),
        .tick_slot               (tick_in.bundle.slot),
        .tick_sys_reload         (tick_in.bundle.sys_reload),
        .failover_req            (tick_in.bundle.failover_req),
        .failover_req_other      (failover_req_other),
        .excursion_tgl           (excursion_tgl),
        .sys_failover            (sys_failover_q),
        .ref_down                (ref_down),
        .sec_distrusted          (tick_in.sec_distrusted_kept),
        .pri_blamed              (tick_in.pri_blamed_kept),
        .manual_to_secondary     (manual_to_secondary),
        .manual_to_primary       (manual_to_primary),
        .cfg_sel_secondary       (cfg.active.fo_sel_secondary),
        .lockout_slots           (cfg.active.fo_lockout),
        .slow_win                (cfg.active.det_slow_win),
        .pri_valid               (pri_valid),
        .secondary_valid         (secondary_valid),
        .corr_next               (int_corr_next),
        .main_select             (select),
        .main_switch_to_secondary(switch_to_secondary),
        .main_switch_to_primary  (switch_to_primary),
        .main_clear_offset       (clear_offset),
        .main_reloading          (reloading),
        .main_stale              (stale),
        .main_reload_req         (reload_req),
        .main_restart_tgl        (xc_restart_tgl),
        .main_span               (span),
        .main_holdover           (holdover),
        .main_lockout            (lockout),
        .main_both_bad           (both_bad),
        .main_state              (ctrl_state),
        .mismatch                (lockstep_mismatch)
    );
  end else begin : g_no_lockstep
    logic unused_state;
    assign unused_state      = ^ctrl_state;
    assign lockstep_mismatch = 1'b0;
  end

  assign on_secondary = select[SEL_SECONDARY];
  assign src_time     = on_secondary ? int_time : pri_time;
  assign src_stale    = stale;

  // Output
  logic source_valid;
  logic out_valid;

  assign source_valid = !stale && (on_secondary ? (secondary_valid && !ref_down) : !reloading);

  wtb_out_stage u_out (
      .clk                   (clk_sys),
      .rst_n                 (rst_n),
      .pri_time_in           (pri_time),
      .int_time_in           (int_time),
      .int_full_in           (int_full),
      .int_corr_apply_in     (int_corr_apply),
      .int_corr_in           (int_corr),
      .select_in             (select),
      .switch_to_secondary_in(switch_to_secondary),
      .switch_to_primary_in  (switch_to_primary),
      .clear_offset_in       (clear_offset),
      .source_valid_in       (source_valid),
      .status_in             ({lockout, holdover, both_bad, on_secondary}),
      .inc                   (cfg.active.pri_inc),
      .step                  (step),
      .out_time              (tb_time),
      .out_valid             (out_valid),
      .out_status            (tb_status),
      .monotonic_fault       (monotonic_fault)
  );

  // After a restart the output pipeline still carries valid samples from before the stop,
  // so we hold tb_valid low across it until the stale source has reached the output.
  logic [RESTART_HOLD_W-1:0] restart_hold_q;

  always_ff @(posedge clk_sys) begin
    if (!rst_n) begin
      restart_hold_q <= '0;
    end else if (tick_in.stall) begin
      restart_hold_q <= RESTART_HOLD_W'(RESTART_HOLD);
    end else if (restart_hold_q != '0) begin
      restart_hold_q <= restart_hold_q - 1'b1;
    end
  end

  // clk_ref saw clk_sys stopped, or clk_sys saw that it missed clk_ref edges. With both
  // sources distrusted the output keeps running on its source but is marked invalid.
  assign tb_valid = out_valid && !tb_status.both_bad && !sys_lost && !tick_in.stall &&
      (restart_hold_q == '0);

endmodule

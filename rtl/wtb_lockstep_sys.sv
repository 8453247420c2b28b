// Lockstep copy of the failover controller. The copy gets every input and its reset two
// cycles late and keeps its state inverted. We compare each of its outputs and its whole
// state with the main controller's two cycles earlier, so a flipped register on either
// side shows within three cycles even when no output has moved yet. The mismatch is
// sticky until the clk_sys reset.
module wtb_lockstep_sys
  import wtb_pkg::*;
#(
    localparam int unsigned SLOW_WIN_W = $bits(cfg_reset().det_slow_win)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    tick,
    input  logic                    tick_skipped,
    input  logic                    sys_stall,
    input  logic                    ref_restarting,
    input  logic                    snap_tick,
    input  logic                    tick_valid,
    input  logic                    tick_slot,
    input  logic                    tick_sys_reload,
    input  logic                    failover_req,
    input  logic                    failover_req_other,
    input  logic                    excursion_tgl,
    input  logic                    sys_failover,
    input  logic                    ref_down,
    input  logic                    sec_distrusted,
    input  logic                    pri_blamed,
    input  logic                    manual_to_secondary,
    input  logic                    manual_to_primary,
    input  logic                    cfg_sel_secondary,
    input  logic [FO_LOCKOUT_W-1:0] lockout_slots,
    input  logic [  SLOW_WIN_W-1:0] slow_win,
    input  logic                    pri_valid,
    input  logic                    secondary_valid,
    input  logic                    corr_next,
    input  logic [             1:0] main_select,
    input  logic                    main_switch_to_secondary,
    input  logic                    main_switch_to_primary,
    input  logic                    main_clear_offset,
    input  logic                    main_reloading,
    input  logic                    main_stale,
    input  logic                    main_reload_req,
    input  logic                    main_restart_tgl,
    input  logic                    main_span,
    input  logic                    main_holdover,
    input  logic                    main_lockout,
    input  logic                    main_both_bad,
    input  logic [  FO_STATE_W-1:0] main_state,
    output logic                    mismatch
);

  typedef struct packed {
    logic tick;
    logic tick_skipped;
    logic sys_stall;
    logic ref_restarting;
    logic snap_tick;
    logic tick_valid;
    logic tick_slot;
    logic tick_sys_reload;
    logic failover_req;
    logic failover_req_other;
    logic excursion_tgl;
    logic sys_failover;
    logic ref_down;
    logic sec_distrusted;
    logic pri_blamed;
    logic manual_to_secondary;
    logic manual_to_primary;
    logic cfg_sel_secondary;
    logic [FO_LOCKOUT_W-1:0] lockout_slots;
    logic [SLOW_WIN_W-1:0] slow_win;
    logic pri_valid;
    logic secondary_valid;
    logic corr_next;
  } inputs_t;

  typedef struct packed {
    logic [1:0] select;
    logic switch_to_secondary;
    logic switch_to_primary;
    logic clear_offset;
    logic reloading;
    logic stale;
    logic reload_req;
    logic restart_tgl;
    logic span;
    logic holdover;
    logic lockout;
    logic both_bad;
    logic [FO_STATE_W-1:0] state;
  } outputs_t;

  // Delay lines, delayed reset and comparator
  inputs_t  inputs;
  inputs_t  late;
  outputs_t main;
  outputs_t copy;
  logic     copy_rst_n;

  wtb_lockstep_cmp #(
      .INPUT_W ($bits(inputs_t)),
      .OUTPUT_W($bits(outputs_t))
  ) u_cmp (
      .clk         (clk),
      .rst_n       (rst_n),
      .inputs      (inputs),
      .copy_inputs (late),
      .copy_rst_n  (copy_rst_n),
      .main_outputs(main),
      .copy_outputs(copy),
      .mismatch    (mismatch)
  );

  // Inputs
  always_comb begin
    inputs.tick                = tick;
    inputs.tick_skipped        = tick_skipped;
    inputs.sys_stall           = sys_stall;
    inputs.ref_restarting      = ref_restarting;
    inputs.snap_tick           = snap_tick;
    inputs.tick_valid          = tick_valid;
    inputs.tick_slot           = tick_slot;
    inputs.tick_sys_reload     = tick_sys_reload;
    inputs.failover_req        = failover_req;
    inputs.failover_req_other  = failover_req_other;
    inputs.excursion_tgl       = excursion_tgl;
    inputs.sys_failover        = sys_failover;
    inputs.ref_down            = ref_down;
    inputs.sec_distrusted      = sec_distrusted;
    inputs.pri_blamed          = pri_blamed;
    inputs.manual_to_secondary = manual_to_secondary;
    inputs.manual_to_primary   = manual_to_primary;
    inputs.cfg_sel_secondary   = cfg_sel_secondary;
    inputs.lockout_slots       = lockout_slots;
    inputs.slow_win            = slow_win;
    inputs.pri_valid           = pri_valid;
    inputs.secondary_valid     = secondary_valid;
    inputs.corr_next           = corr_next;
  end

  // Delayed copy
  wtb_fo_ctrl #(
      .INVERT_STATE(1'b1)
  ) u_copy (
      .clk                (clk),
      .rst_n              (copy_rst_n),
      .tick               (late.tick),
      .tick_skipped       (late.tick_skipped),
      .sys_stall          (late.sys_stall),
      .ref_restarting     (late.ref_restarting),
      .snap_tick          (late.snap_tick),
      .tick_valid         (late.tick_valid),
      .tick_slot          (late.tick_slot),
      .tick_sys_reload    (late.tick_sys_reload),
      .failover_req       (late.failover_req),
      .failover_req_other (late.failover_req_other),
      .excursion_tgl      (late.excursion_tgl),
      .sys_failover       (late.sys_failover),
      .ref_down           (late.ref_down),
      .sec_distrusted     (late.sec_distrusted),
      .pri_blamed         (late.pri_blamed),
      .manual_to_secondary(late.manual_to_secondary),
      .manual_to_primary  (late.manual_to_primary),
      .cfg_sel_secondary  (late.cfg_sel_secondary),
      .lockout_slots      (late.lockout_slots),
      .slow_win           (late.slow_win),
      .pri_valid          (late.pri_valid),
      .secondary_valid    (late.secondary_valid),
      .corr_next          (late.corr_next),
      .select             (copy.select),
      .switch_to_secondary(copy.switch_to_secondary),
      .switch_to_primary  (copy.switch_to_primary),
      .clear_offset       (copy.clear_offset),
      .reloading          (copy.reloading),
      .stale              (copy.stale),
      .reload_req         (copy.reload_req),
      .restart_tgl        (copy.restart_tgl),
      .span               (copy.span),
      .holdover           (copy.holdover),
      .lockout            (copy.lockout),
      .both_bad           (copy.both_bad),
      .state_out          (copy.state)
  );

  // Main outputs
  always_comb begin
    main.select              = main_select;
    main.switch_to_secondary = main_switch_to_secondary;
    main.switch_to_primary   = main_switch_to_primary;
    main.clear_offset        = main_clear_offset;
    main.reloading           = main_reloading;
    main.stale               = main_stale;
    main.reload_req          = main_reload_req;
    main.restart_tgl         = main_restart_tgl;
    main.span                = main_span;
    main.holdover            = main_holdover;
    main.lockout             = main_lockout;
    main.both_bad            = main_both_bad;
    main.state               = main_state;
  end

endmodule

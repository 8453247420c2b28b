// Safety timebase top level. Flat ports outside, interfaces between the units inside.
// clk_sys carries the primary timer, the register unit and the output multiplexer,
// clk_ref carries the secondary timer and every unit that judges the two timers.
module wtb_top
  import wtb_pkg::*;
#(
    parameter bit EN_FRESH    = 1'b1,
    parameter bit EN_SELFTEST = 1'b1,
    parameter bit EN_LOCKSTEP = 1'b1,
    parameter bit EN_NET      = 1'b1
) (
    input  logic                     clk_sys,
    input  logic                     rst_sys_n,
    input  logic                     clk_ref,
    input  logic                     rst_ref_n,
    input  logic                     clk_net,
    input  logic                     rst_net_n,
    input  logic  [   NET_SEC_W-1:0] net_sec,
    input  logic  [  NET_NSEC_W-1:0] net_nsec,
    input  logic                     net_valid,
    input  logic  [  APB_ADDR_W-1:0] paddr,
    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic  [            31:0] pwdata,
    input  logic  [             3:0] pstrb,
    input  logic  [             2:0] pprot,
    output logic  [            31:0] prdata,
    output logic                     pready,
    output logic                     pslverr,
    input  logic  [ FAULT_EXT_N-1:0] fault_in,
    input  logic  [     FRESH_N-1:0] fresh_evt_tgl,
    input  logic  [ (FRESH_N*8)-1:0] fresh_evt_seq,
    input  logic  [(FRESH_N*32)-1:0] fresh_evt_crc,
    output logic                     irq,
    output logic                     nmi,
    output logic                     reset_req,
    output logic                     safe_state,
    output logic                     error_out,
    output logic                     sys_irq,
    output time_t                    tb_time,
    output logic                     tb_valid,
    output logic  [ TB_STATUS_W-1:0] tb_status
);

  // Resets
  logic rst_sys_sync_n;
  logic rst_ref_sync_n;
  logic rst_net_sync_n;

  wtb_reset_sync u_sys_reset_sync (
      .clk      (clk_sys),
      .rst_pin_n(rst_sys_n),
      .rst_n    (rst_sys_sync_n)
  );

  wtb_reset_sync u_ref_reset_sync (
      .clk      (clk_ref),
      .rst_pin_n(rst_ref_n),
      .rst_n    (rst_ref_sync_n)
  );

  wtb_reset_sync u_net_reset_sync (
      .clk      (clk_net),
      .rst_pin_n(rst_net_n),
      .rst_n    (rst_net_sync_n)
  );

  // Interfaces between units
  wtb_apb_if apb_if ();
  wtb_tick_if tick_if ();
  wtb_snap_if snap_if ();
  wtb_cfg_if sys_cfg_if ();
  wtb_cfg_if ref_cfg_if ();
  wtb_xfer_if xfer_if ();
  wtb_ref_stat_if stat_if ();

  // APB port
  assign apb_if.paddr   = paddr;
  assign apb_if.psel    = psel;
  assign apb_if.penable = penable;
  assign apb_if.pwrite  = pwrite;
  assign apb_if.pwdata  = pwdata;
  assign apb_if.pstrb   = pstrb;
  assign apb_if.pprot   = pprot;
  assign prdata         = apb_if.prdata;
  assign pready         = apb_if.pready;
  assign pslverr        = apb_if.pslverr;

  // ---------------------------------------------------------------------------
  // clk_ref units
  // ---------------------------------------------------------------------------

  // Secondary timer
  logic         [ RAW_TICK_W-1:0] tick_count;
  logic                           slot_next;
  time_t                          sec_time;
  logic                           sec_valid;
  tick_bundle_t                   sec_bundle;
  tick_num_t                      tick_num_next;

  // Live failover requests of the fault unit
  logic                           failover_req;
  logic                           failover_req_other;

  // Servo outputs used by the secondary and the bundle
  trim_t                          servo_trim;
  logic signed  [BASE_CORR_W-1:0] base_corr;
  logic                           base_corr_valid;
  logic signed  [HOLD_CORR_W-1:0] hold_corr;
  logic                           hold_corr_valid;
  logic                           servo_sat;

  // A pair that says clk_ref was lost reseeds the secondary from itself. While the
  // secondary is distrusted and the output is on the primary, every pair rebases it onto
  // the output time, so that a clk_sys reset reloads the primary from a secondary that
  // stayed on the output time.
  logic                           reseed_req;
  logic                           follow_req;
  logic                           sec_distrusted;

  assign reseed_req = snap_if.snap_valid && snap_if.snap.ref_lost;
  assign follow_req = snap_if.snap_valid && sec_distrusted && !snap_if.snap.on_secondary;

  wtb_secondary_timer u_secondary (
      .clk            (clk_ref),
      .rst_n          (rst_ref_sync_n),
      .cfg            (ref_cfg_if),
      .trim           (servo_trim),
      .base_corr      (base_corr),
      .base_corr_valid(base_corr_valid),
      .op             (xfer_if.op),
      .op_tgl         (xfer_if.op_tgl),
      .snap_in        (snap_if),
      .reseed_req     (reseed_req),
      .follow_req     (follow_req),
      .tick_count     (tick_count),
      .slot_next      (slot_next),
      .snap_tick_next (),
      .tick_num_next  (tick_num_next),
      .sec_time       (sec_time),
      .sec_valid      (sec_valid),
      .bundle_next    (sec_bundle),
      .op_busy        (),
      .stat           (stat_if)
  );

  // Cross-check
  logic      xc_restart_tgl;
  logic      xc_restart_tgl_ref;
  logic      xc_band;
  logic      xc_missing;
  logic      xc_excursion_tgl;
  logic      xc_excursion_tgl_sys;
  offset_t   xc_offset;
  logic      xc_offset_valid;
  tick_num_t xc_offset_tick;
  logic      xc_offset_on_secondary;
  logic      st_xc_valid;
  logic      st_xc_ready;
  logic      st_xc_above;
  logic      st_xc_negative;
  logic      st_xc_done;
  logic      st_xc_over;

  wtb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_xc_restart_sync (
      .clk  (clk_ref),
      .rst_n(rst_ref_sync_n),
      .d    (xc_restart_tgl),
      .q    (xc_restart_tgl_ref)
  );

  wtb_xcheck u_xcheck (
      .clk                (clk_ref),
      .rst_n              (rst_ref_sync_n),
      .cfg                (ref_cfg_if),
      .snap_in            (snap_if),
      .sec_time           (sec_time),
      .tick_count         (tick_count[TICK_CNT_W-1:0]),
      .sec_valid          (sec_valid),
      .restart_tgl        (xc_restart_tgl_ref),
      .selftest_valid     (st_xc_valid),
      .selftest_ready     (st_xc_ready),
      .selftest_above     (st_xc_above),
      .selftest_negative  (st_xc_negative),
      .selftest_done      (st_xc_done),
      .selftest_over      (st_xc_over),
      .band_fault         (xc_band),
      .missing_fault      (xc_missing),
      .excursion_tgl      (xc_excursion_tgl),
      .offset             (xc_offset),
      .offset_valid       (xc_offset_valid),
      .offset_tick        (xc_offset_tick),
      .offset_on_secondary(xc_offset_on_secondary),
      .stat               (stat_if)
  );

  // Deviation detector
  logic set_reload;
  logic det_fast;
  logic det_slow;
  logic det_phase;
  logic det_lost_sys;
  logic det_sys_reset;
  logic det_sys_reload;
  logic [SLOT_IDX_W-1:0] first_fast_slot;
  logic [SLOT_IDX_W-1:0] first_slow_slot;
  logic [SLOT_IDX_W-1:0] first_phase_slot;
  logic st_det_valid;
  logic st_det_ready;
  logic [1:0] st_det_check;
  logic st_det_above;
  logic st_det_negative;
  logic st_det_done;
  logic st_det_over;
  logic st_det_under;
  logic st_det_off_zero;
  logic det_counted;

  wtb_detector u_detector (
      .clk             (clk_ref),
      .rst_n           (rst_ref_sync_n),
      .cfg             (ref_cfg_if),
      .snap            (snap_if),
      .tick_count      (tick_count[SLOT_TICKS_LOG2+SLOT_IDX_W-1:0]),
      .set_reload      (set_reload),
      .stat            (stat_if),
      .fault_fast      (det_fast),
      .fault_slow      (det_slow),
      .fault_phase     (det_phase),
      .lost_sys        (det_lost_sys),
      .sys_reset       (det_sys_reset),
      .sys_reload      (det_sys_reload),
      .eval            (),
      .counted         (det_counted),
      .first_fast_slot (first_fast_slot),
      .first_slow_slot (first_slow_slot),
      .first_phase_slot(first_phase_slot),
      .inj_valid       (st_det_valid),
      .inj_ready       (st_det_ready),
      .inj_check       (st_det_check),
      .inj_above       (st_det_above),
      .inj_negative    (st_det_negative),
      .inj_done        (st_det_done),
      .inj_over        (st_det_over),
      .inj_under       (st_det_under),
      .inj_off_zero    (st_det_off_zero)
  );

  // Self-test of the detector and cross-check comparators
  logic st_fault_det;
  logic st_fault_xc;
  logic st_net_valid;
  logic st_net_ready;
  logic [1:0] st_net_check;
  logic st_net_above;
  logic st_net_negative;
  logic st_net_done;
  logic st_net_over;
  logic st_net_under;
  logic st_net_off_zero;

  if (EN_SELFTEST) begin : g_selftest
    wtb_selftest #(
        .EN_NET(EN_NET)
    ) u_selftest (
        .clk          (clk_ref),
        .rst_n        (rst_ref_sync_n),
        .cfg          (ref_cfg_if),
        .slot_position(tick_count[SLOT_TICKS_LOG2-1:0]),
        .det_valid    (st_det_valid),
        .det_ready    (st_det_ready),
        .det_check    (st_det_check),
        .det_above    (st_det_above),
        .det_negative (st_det_negative),
        .det_done     (st_det_done),
        .det_over     (st_det_over),
        .det_under    (st_det_under),
        .det_off_zero (st_det_off_zero),
        .net_valid    (st_net_valid),
        .net_ready    (st_net_ready),
        .net_check    (st_net_check),
        .net_above    (st_net_above),
        .net_negative (st_net_negative),
        .net_done     (st_net_done),
        .net_over     (st_net_over),
        .net_under    (st_net_under),
        .net_off_zero (st_net_off_zero),
        .xc_valid     (st_xc_valid),
        .xc_ready     (st_xc_ready),
        .xc_above     (st_xc_above),
        .xc_negative  (st_xc_negative),
        .xc_done      (st_xc_done),
        .xc_over      (st_xc_over),
        .fault_det    (st_fault_det),
        .fault_xc     (st_fault_xc),
        .stat         (stat_if)
    );
  end else begin : g_no_selftest
    logic unused_selftest;

    assign st_det_valid = 1'b0;
    assign st_det_check = '0;
    assign st_det_above = 1'b0;
    assign st_det_negative = 1'b0;
    assign st_xc_valid = 1'b0;
    assign st_xc_above = 1'b0;
    assign st_xc_negative = 1'b0;
    assign st_net_valid = 1'b0;
    assign st_net_check = '0;
    assign st_net_above = 1'b0;
    assign st_net_negative = 1'b0;
    assign st_fault_det = 1'b0;
    assign st_fault_xc = 1'b0;
    assign stat_if.selftest_status = '0;
    assign unused_selftest = ^{st_det_ready, st_det_done, st_det_over, st_det_under,
                               st_det_off_zero, st_xc_ready, st_xc_done, st_xc_over,
                               st_net_ready, st_net_done, st_net_over, st_net_under,
                               st_net_off_zero};
  end

  // Network input, network checks and vote
  logic       vote_fast;
  logic       vote_slow;
  logic       vote_phase;
  logic       vote_band;
  logic       ref_outlier;
  logic       net_outlier;
  logic       net_lost;
  logic       pri_blamed;
  logic       vote_valid;
  net_state_e net_state;
  logic       xc_excursion_voted;
  tick_num_t  tick_gray;

  if (EN_NET) begin : g_net
    wtb_net_if net_if ();
    wtb_vote_if vote_if ();

    wtb_net_bridge u_net_bridge (
        .clk_net      (clk_net),
        .rst_net_n    (rst_net_sync_n),
        .rst_net_pin_n(rst_net_n),
        .net_sec      (net_sec),
        .net_nsec     (net_nsec),
        .net_valid    (net_valid),
        .clk_ref      (clk_ref),
        .rst_ref_n    (rst_ref_sync_n),
        .tick_gray    (tick_gray),
        .net_out      (net_if)
    );

    wtb_net_check u_net_check (
        .clk         (clk_ref),
        .rst_n       (rst_ref_sync_n),
        .cfg         (ref_cfg_if),
        .snap        (snap_if),
        .net         (net_if),
        .tick_count  (tick_count[SLOT_TICKS_LOG2+SLOT_IDX_W-1:0]),
        .det_counted (det_counted),
        .set_reload  (set_reload),
        .vote        (vote_if),
        .stat        (stat_if),
        .inj_valid   (st_net_valid),
        .inj_ready   (st_net_ready),
        .inj_check   (st_net_check),
        .inj_above   (st_net_above),
        .inj_negative(st_net_negative),
        .inj_done    (st_net_done),
        .inj_over    (st_net_over),
        .inj_under   (st_net_under),
        .inj_off_zero(st_net_off_zero)
    );

    wtb_vote u_vote (
        .clk              (clk_ref),
        .rst_n            (rst_ref_sync_n),
        .cfg              (ref_cfg_if),
        .set_reload       (set_reload),
        .net_state_kept   (tick_if.net_state_kept),
        .net              (net_if),
        .check            (vote_if),
        .det_fast         (det_fast),
        .det_slow         (det_slow),
        .det_phase        (det_phase),
        .xc_band          (xc_band),
        .excursion_tgl_in (xc_excursion_tgl),
        .fault_fast       (vote_fast),
        .fault_slow       (vote_slow),
        .fault_phase      (vote_phase),
        .fault_band       (vote_band),
        .ref_outlier      (ref_outlier),
        .net_outlier      (net_outlier),
        .net_lost         (net_lost),
        .sec_distrusted   (sec_distrusted),
        .pri_blamed       (pri_blamed),
        .excursion_tgl_out(xc_excursion_voted),
        .vote_valid       (vote_valid),
        .net_state        (net_state),
        .stat             (stat_if)
    );
  end else begin : g_no_net
    logic unused_net;

    // Without the vote every episode blames the primary
    assign vote_fast = det_fast;
    assign vote_slow = det_slow;
    assign vote_phase = det_phase;
    assign vote_band = xc_band;
    assign ref_outlier = 1'b0;
    assign net_outlier = 1'b0;
    assign net_lost = 1'b0;
    assign sec_distrusted = 1'b0;
    assign pri_blamed = 1'b0;
    assign xc_excursion_voted = xc_excursion_tgl;
    assign vote_valid = 1'b0;
    assign net_state = NET_OFF;
    assign st_net_ready = 1'b1;
    assign st_net_done = 1'b0;
    assign st_net_over = 1'b0;
    assign st_net_under = 1'b0;
    assign st_net_off_zero = 1'b0;
    assign stat_if.net_nr_val = '0;
    assign stat_if.net_pn_val = '0;
    assign stat_if.net_status = '0;
    assign stat_if.vote_blames = '0;
    assign stat_if.vote_net = '0;
    assign unused_net = ^{clk_net, rst_net_n, rst_net_sync_n, net_sec, net_nsec, net_valid,
                          tick_gray, det_counted, st_net_valid, st_net_check, st_net_above,
                          st_net_negative, tick_if.net_state_kept};
  end

  // Discipline servo
  wtb_servo u_servo (
      .clk                (clk_ref),
      .rst_n              (rst_ref_sync_n),
      .cfg                (ref_cfg_if),
      .tick_count         (tick_count[SLOT_TICKS_LOG2+SLOT_IDX_W-1:0]),
      .offset             (xc_offset),
      .offset_valid       (xc_offset_valid),
      .offset_tick        (xc_offset_tick),
      .offset_on_secondary(xc_offset_on_secondary),
      .failover_req       (failover_req),
      .sec_distrusted     (sec_distrusted),
      .fault_fast         (vote_fast),
      .fault_slow         (vote_slow),
      .fault_phase        (vote_phase),
      .first_fast_slot    (first_fast_slot),
      .first_slow_slot    (first_slow_slot),
      .first_phase_slot   (first_phase_slot),
      .trim               (servo_trim),
      .base_corr          (base_corr),
      .base_corr_valid    (base_corr_valid),
      .hold_corr          (hold_corr),
      .hold_corr_valid    (hold_corr_valid),
      .holdover           (),
      .sat_fault          (servo_sat),
      .stat               (stat_if)
  );

  // Ref configuration copy and ref register window
  fault_vec_t fault_confirm;
  logic       cfg_load_next;
  logic       lkg_load_next;
  logic       lkg_update_next;
  logic       load_gen_next;
  load_kind_t load_kind_next;
  logic       ref_rollback;
  logic       ref_integrity;

  wtb_cfg_ref #(
      .EN_NET(EN_NET)
  ) u_cfg_ref (
      .clk                (clk_ref),
      .rst_n              (rst_ref_sync_n),
      .xfer               (xfer_if),
      .cfg                (ref_cfg_if),
      .snap               (snap_if),
      .stat               (stat_if),
      .slot_next          (slot_next),
      .fault_confirm      (fault_confirm),
      .cfg_load           (cfg_load_next),
      .lkg_load           (lkg_load_next),
      .lkg_update         (lkg_update_next),
      .load_gen           (load_gen_next),
      .load_kind          (load_kind_next),
      .fault_rollback     (ref_rollback),
      .fault_reg_integrity(ref_integrity),
      .set_reload         (set_reload)
  );

  // Fault unit
  fault_vec_t ref_faults;
  logic       ls_fault_mismatch;

  always_comb begin
    ref_faults                  = '0;
    ref_faults[F_LOST_SYS]      = det_lost_sys;
    ref_faults[F_SYS_RESET]     = det_sys_reset;
    ref_faults[F_FAST]          = vote_fast;
    ref_faults[F_SLOW]          = vote_slow;
    ref_faults[F_PHASE]         = vote_phase;
    ref_faults[F_XC_BAND]       = vote_band;
    ref_faults[F_XC_MISSING]    = xc_missing;
    ref_faults[F_SERVO_SAT]     = servo_sat;
    ref_faults[F_ROLLBACK]      = ref_rollback;
    ref_faults[F_REG_INTEGRITY] = ref_integrity;
    ref_faults[F_ST_DETECTOR]   = st_fault_det;
    ref_faults[F_ST_XCHECK]     = st_fault_xc;
    ref_faults[F_LS_FAULT]      = ls_fault_mismatch;
    ref_faults[F_REF_OUTLIER]   = ref_outlier;
    ref_faults[F_NET_OUTLIER]   = net_outlier;
    ref_faults[F_NET_LOST]      = net_lost;
  end

  wtb_fault #(
      .EN_LOCKSTEP(EN_LOCKSTEP)
  ) u_fault (
      .clk               (clk_ref),
      .rst_n             (rst_ref_sync_n),
      .ref_faults        (ref_faults),
      .fault_in          (fault_in),
      .sec_time          (sec_time),
      .snap_if           (snap_if),
      .cfg_if            (ref_cfg_if),
      .stat_if           (stat_if),
      .fault_levels      (),
      .confirm           (fault_confirm),
      .confirm_sensitive (),
      .irq               (irq),
      .nmi               (nmi),
      .reset_req         (reset_req),
      .safe_state        (safe_state),
      .error_out         (error_out),
      .failover_req      (failover_req),
      .failover_req_other(failover_req_other),
      .lockstep_mismatch (ls_fault_mismatch)
  );

  // Tick bundle of the next tick
  tick_bundle_t bundle_next;

  always_comb begin
    bundle_next                    = sec_bundle;
    bundle_next.cfg_load           = cfg_load_next;
    bundle_next.lkg_load           = lkg_load_next;
    bundle_next.lkg_update         = lkg_update_next;
    bundle_next.load_gen           = load_gen_next;
    bundle_next.load_kind          = load_kind_next;
    bundle_next.sys_reload         = det_sys_reload;
    bundle_next.failover_req       = failover_req;
    bundle_next.failover_req_other = failover_req_other;
    bundle_next.hold_corr_valid    = hold_corr_valid;
    bundle_next.hold_corr          = hold_corr;
    bundle_next.vote_valid         = vote_valid;
    bundle_next.net_state          = net_state;
    bundle_next.sec_distrusted     = sec_distrusted;
    bundle_next.pri_blamed         = pri_blamed;
  end

  // ---------------------------------------------------------------------------
  // Crossings
  // ---------------------------------------------------------------------------

  wtb_tick_bridge u_tick_bridge (
      .clk_ref      (clk_ref),
      .rst_ref_n    (rst_ref_sync_n),
      .clk_sys      (clk_sys),
      .rst_sys_n    (rst_sys_sync_n),
      .rst_sys_pin_n(rst_sys_n),
      .rst_ref_pin_n(rst_ref_n),
      .bundle_next  (bundle_next),
      .tick_num_next(tick_num_next),
      .sys_lost     (det_lost_sys),
      .tick_gray    (tick_gray),
      .tick_out     (tick_if)
  );

  time_t      pri_time;
  logic       pri_valid;
  time_t      src_time;
  logic       src_stale;
  logic       on_secondary;
  logic       span;
  logic       ref_stalled;
  fault_vec_t sys_faults;

  wtb_snap_bridge u_snap_bridge (
      .clk_sys      (clk_sys),
      .rst_sys_n    (rst_sys_sync_n),
      .clk_ref      (clk_ref),
      .rst_ref_n    (rst_ref_sync_n),
      .rst_sys_pin_n(rst_sys_n),
      .tick_in      (tick_if),
      .pri_time     (pri_time),
      .src_time     (src_time),
      .on_secondary (on_secondary),
      .span         (span),
      .ref_lost     (ref_stalled),
      .src_valid    (on_secondary || pri_valid),
      .src_stale    (src_stale),
      .sys_faults   (sys_faults),
      .snap_out     (snap_if)
  );

  wtb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_xc_excursion_sync (
      .clk  (clk_sys),
      .rst_n(rst_sys_sync_n),
      .d    (xc_excursion_voted),
      .q    (xc_excursion_tgl_sys)
  );

  // ---------------------------------------------------------------------------
  // clk_sys units
  // ---------------------------------------------------------------------------

  // Lost clk_ref
  logic lost_ref;
  logic lost_ref_clear;

  wtb_lost_ref u_lost_ref (
      .clk        (clk_sys),
      .rst_n      (rst_sys_sync_n),
      .cfg        (sys_cfg_if),
      .tick       (tick_if),
      .clear      (lost_ref_clear),
      .lost_ref   (lost_ref),
      .ref_stalled(ref_stalled)
  );

  // Primary timer. The register unit completes an operation at its apply tick or, when clk_sys
  // skipped that tick, at the first tick it observes after it.
  logic slew_done;
  logic reload_req;
  logic op_apply;

  wtb_primary_timer u_primary (
      .clk_sys    (clk_sys),
      .rst_n      (rst_sys_sync_n),
      .ticks      (tick_if),
      .cfg        (sys_cfg_if),
      .op         (xfer_if.op),
      .op_apply   (op_apply),
      .reload_req (reload_req),
      .time_out   (pri_time),
      .time_valid (pri_valid),
      .slew_busy  (),
      .slew_done  (slew_done),
      .reload_done()
  );

  // Freshness monitors
  logic [FRESH_N-1:0]       heartbeat;
  logic [FRESH_N-1:0]       fresh_alarm;
  logic [       31:0]       fresh_status;
  logic [FRESH_N-1:0][31:0] fresh_last;

  if (EN_FRESH) begin : g_fresh
    logic step_apply;

    assign step_apply = op_apply && (xfer_if.op.kind == OP_STEP);

    wtb_fresh u_fresh (
        .clk       (clk_sys),
        .rst_n     (rst_sys_sync_n),
        .cfg       (sys_cfg_if),
        .now       (tb_time[TIME_W-1:FRAC_W]),
        .tb_valid  (tb_valid),
        .step_apply(step_apply),
        .heartbeat (heartbeat),
        .evt_tgl   (fresh_evt_tgl),
        .evt_seq   (fresh_evt_seq),
        .evt_crc   (fresh_evt_crc),
        .alarm     (fresh_alarm),
        .status    (fresh_status),
        .last      (fresh_last)
    );
  end else begin : g_no_fresh
    assign fresh_alarm  = '0;
    assign fresh_status = '0;
    assign fresh_last   = '0;
  end

  // Register unit
  logic manual_to_secondary;
  logic manual_to_primary;
  logic sys_access;
  logic sys_integrity;
  tb_status_t tb_status_q;

  wtb_regs #(
      .EN_FRESH   (EN_FRESH),
      .EN_SELFTEST(EN_SELFTEST),
      .EN_LOCKSTEP(EN_LOCKSTEP),
      .EN_NET     (EN_NET)
  ) u_regs (
      .clk                (clk_sys),
      .rst_n              (rst_sys_sync_n),
      .apb                (apb_if),
      .cfg                (sys_cfg_if),
      .xfer               (xfer_if),
      .ticks              (tick_if),
      .lost_ref           (lost_ref),
      .ref_stalled        (ref_stalled),
      .lost_ref_clear     (lost_ref_clear),
      .slew_done          (slew_done),
      .op_apply           (op_apply),
      .out_time           (tb_time),
      .tb_valid           (tb_valid),
      .tb_status          (tb_status_q),
      .fresh_status       (fresh_status),
      .fresh_last         (fresh_last),
      .heartbeat          (heartbeat),
      .manual_to_secondary(manual_to_secondary),
      .manual_to_primary  (manual_to_primary),
      .sys_irq            (sys_irq),
      .fault_access       (sys_access),
      .fault_reg_integrity(sys_integrity)
  );

  // Failover multiplexer
  logic monotonic_fault;
  logic both_bad;
  logic ls_failover_mismatch;

  always_comb begin
    sys_faults                  = '0;
    sys_faults[F_LOST_REF]      = lost_ref;
    sys_faults[F_REG_INTEGRITY] = sys_integrity;
    sys_faults[F_ACCESS]        = sys_access;
    sys_faults[F_MONOTONIC]     = monotonic_fault;
    sys_faults[F_BOTH_BAD]      = both_bad;
    sys_faults[F_LS_FAILOVER]   = ls_failover_mismatch;
    for (int unsigned c = 0; c < FRESH_N; c++) begin
      sys_faults[32'(F_FRESH0)+c] = fresh_alarm[c];
    end
  end

  // The failover follows the live clk_ref stall, so the output resumes once clk_ref runs
  // again. The sticky lost flag is for software and the register window.
  wtb_failover #(
      .EN_LOCKSTEP(EN_LOCKSTEP)
  ) u_failover (
      .clk_sys            (clk_sys),
      .rst_n              (rst_sys_sync_n),
      .tick_in            (tick_if),
      .cfg                (sys_cfg_if),
      .pri_time           (pri_time),
      .pri_valid          (pri_valid),
      .lost_ref           (ref_stalled),
      .sys_lost           (tick_if.sys_lost),
      .sys_faults         (sys_faults),
      .failover_req_other (tick_if.bundle.failover_req_other),
      .excursion_tgl      (xc_excursion_tgl_sys),
      .manual_to_secondary(manual_to_secondary),
      .manual_to_primary  (manual_to_primary),
      .tb_time            (tb_time),
      .tb_valid           (tb_valid),
      .tb_status          (tb_status_q),
      .src_time           (src_time),
      .src_stale          (src_stale),
      .on_secondary       (on_secondary),
      .span               (span),
      .reload_req         (reload_req),
      .xc_restart_tgl     (xc_restart_tgl),
      .monotonic_fault    (monotonic_fault),
      .both_bad           (both_bad),
      .lockstep_mismatch  (ls_failover_mismatch)
  );

  assign tb_status = tb_status_q;

  // Event inputs of the minimal build and the tick count above the slot index
  logic unused_inputs;
  assign unused_inputs = ^{
    EN_FRESH ? '0 : {fresh_evt_tgl, fresh_evt_seq, fresh_evt_crc, heartbeat},
    tick_count[RAW_TICK_W-1:SLOT_TICKS_LOG2+SLOT_IDX_W]
  };

endmodule

// Proof harness of the failover controller's lockstep copy inside the failover unit
module wtb_lockstep_sys_prop
  import wtb_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         tick,
    input logic         skipped,
    input tick_num_t    tick_num,
    input tick_bundle_t bundle,
    input logic         ref_in_reset,
    input logic         tick_sys_lost,
    input logic         stall,
    input logic         sec_distrusted,
    input logic         pri_blamed,
    input cfg_t         cfg_active,
    input logic         cfg_load,
    input time_t        pri_time,
    input logic         pri_valid,
    input logic         lost_ref,
    input logic         sys_lost,
    input fault_vec_t   sys_faults,
    input logic         failover_req_other,
    input logic         excursion_tgl,
    input logic         manual_to_secondary,
    input logic         manual_to_primary
);

  // Unit under proof, its interfaces driven by the free inputs
  wtb_tick_if tick_if ();
  wtb_cfg_if cfg_if ();

  assign tick_if.tick                = tick;
  assign tick_if.skipped             = skipped;
  assign tick_if.tick_num            = tick_num;
  assign tick_if.bundle              = bundle;
  assign tick_if.ref_in_reset        = ref_in_reset;
  assign tick_if.sys_lost            = tick_sys_lost;
  assign tick_if.stall               = stall;
  assign tick_if.sec_distrusted_kept = sec_distrusted;
  assign tick_if.pri_blamed_kept     = pri_blamed;
  assign tick_if.net_state_kept      = NET_OFF;
  assign cfg_if.active               = cfg_active;
  assign cfg_if.load                 = cfg_load;

  logic on_secondary;
  logic both_bad;
  logic lockstep_mismatch;

  wtb_failover #(
      .EN_LOCKSTEP(1'b1)
  ) u_failover (
      .clk_sys            (clk),
      .rst_n              (rst_n),
      .tick_in            (tick_if),
      .cfg                (cfg_if),
      .pri_time           (pri_time),
      .pri_valid          (pri_valid),
      .lost_ref           (lost_ref),
      .sys_lost           (sys_lost),
      .sys_faults         (sys_faults),
      .failover_req_other (failover_req_other),
      .excursion_tgl      (excursion_tgl),
      .manual_to_secondary(manual_to_secondary),
      .manual_to_primary  (manual_to_primary),
      .tb_time            (),
      .tb_valid           (),
      .tb_status          (),
      .src_time           (),
      .src_stale          (),
      .on_secondary       (on_secondary),
      .span               (),
      .reload_req         (),
      .xc_restart_tgl     (),
      .monotonic_fault    (),
      .both_bad           (both_bad),
      .lockstep_mismatch  (lockstep_mismatch)
  );

  // The proof starts in reset
  logic started_q;

  wtb_prop_start u_start (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started_q)
  );

  // Properties, each one expression per clock
  logic comparing;

  assign comparing = u_failover.g_lockstep.u_lockstep_sys.u_cmp.compare;

  always_ff @(posedge clk) begin
    if (started_q) begin
      // the copy never disagrees with the main controller, in reset too
      assert (!lockstep_mismatch);
    end
  end

  // Scenes the proof must be able to reach, the second after a reset in mid-run
  logic rerun_q;

  wtb_prop_rerun u_rerun (
      .clk      (clk),
      .rst_n    (rst_n),
      .started  (started_q),
      .comparing(comparing),
      .rerun    (rerun_q)
  );

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (comparing && on_secondary && u_failover.holdover);
      cover (comparing && rerun_q && on_secondary);
      cover (comparing && both_bad && !on_secondary);
    end
  end

endmodule

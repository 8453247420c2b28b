// Fault unit on clk_ref
//
// We gather the 64 fault levels here: the ref-side bits from the other ref units, the
// sys-side bits that arrive already synchronized, and the fault_in pins through their
// own synchronizers. The core confirms and reacts, and the log storage keeps one entry
// per cycle with a confirmation. The merged levels go out again for the lockstep copy.
module wtb_fault
  import wtb_pkg::*;
#(
    parameter bit EN_LOCKSTEP = 1'b0
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  fault_vec_t                             ref_faults,
    input  logic                 [FAULT_EXT_N-1:0] fault_in,
    input  time_t                                  sec_time,
           wtb_snap_if.sink                        snap_if,
           wtb_cfg_if.dst                          cfg_if,
           wtb_ref_stat_if.fault                   stat_if,
    output fault_vec_t                             fault_levels,
    output fault_vec_t                             confirm,
    output logic                                   confirm_sensitive,
    output logic                                   irq,
    output logic                                   nmi,
    output logic                                   reset_req,
    output logic                                   safe_state,
    output logic                                   error_out,
    output logic                                   failover_req,
    output logic                                   failover_req_other,
    output logic                                   lockstep_mismatch
);

  localparam fault_vec_t EXT_MASK = {{FAULT_EXT_N{1'b1}}, {(FAULT_N - FAULT_EXT_N) {1'b0}}};
  // Register integrity is checked in both domains, so its level may come from either side
  localparam fault_vec_t SHARED_MASK = fault_vec_t'(1) << F_REG_INTEGRITY;
  localparam fault_vec_t REF_MASK = (~EXT_MASK & ~SYS_FAULT_MASK) | SHARED_MASK;

  // External pins
  logic [FAULT_EXT_N-1:0] fault_in_sync;

  wtb_sync #(
      .WIDTH(FAULT_EXT_N),
      .RESET_VALUE('0)
  ) u_fault_in_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(fault_in),
      .q(fault_in_sync)
  );

  // Merged levels
  assign fault_levels = (ref_faults & REF_MASK) | (snap_if.sys_faults & SYS_FAULT_MASK) |
      {fault_in_sync, {(FAULT_N - FAULT_EXT_N) {1'b0}}};

  // Core
  react_t                         react_level;
  logic                           log_we;
  logic       [    LOG_IDX_W-1:0] log_waddr;
  fault_vec_t                     log_wvec;
  logic       [         NS_W-1:0] log_wtime;
  logic       [    LOG_SEQ_W-1:0] log_wseq;
  logic       [    LOG_IDX_W-1:0] log_raddr;
  logic                           log_rvalid;
  logic                           core_error_out;
  logic       [FAULT_STATE_W-1:0] core_state;

  wtb_fault_core #(
      .INVERT_STATE(1'b0)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .fault_levels(fault_levels),
      .fault_cfg(cfg_if.active.fault),
      .err_period(cfg_if.active.err_period),
      .err_sev(cfg_if.active.err_sev),
      .time_ns(sec_time[TIME_W-1:FRAC_W]),
      .fault_clear(stat_if.fault_clear),
      .log_retire(stat_if.log_retire),
      .log_index(stat_if.log_index),
      .status(stat_if.fault_status),
      .live(stat_if.fault_live),
      .confirm(confirm),
      .confirm_sensitive(confirm_sensitive),
      .react_level(react_level),
      .failover_req_other(failover_req_other),
      .error_out(core_error_out),
      .log_we(log_we),
      .log_waddr(log_waddr),
      .log_wvec(log_wvec),
      .log_wtime(log_wtime),
      .log_wseq(log_wseq),
      .log_raddr(log_raddr),
      .log_rvalid(log_rvalid),
      .log_count(stat_if.log_count),
      .log_overflow(stat_if.log_overflow),
      .log_next_seq(stat_if.log_next_seq),
      .state_out(core_state)
  );

  // Lockstep copy of the core
  if (EN_LOCKSTEP) begin : g_lockstep
    wtb_lockstep_ref u_lockstep_ref (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .fault_levels           (fault_levels),
        .fault_cfg              (cfg_if.active.fault),
        .err_period             (cfg_if.active.err_period),
        .err_sev                (cfg_if.active.err_sev),
        .time_ns                (sec_time[TIME_W-1:FRAC_W]),
        .fault_clear            (stat_if.fault_clear),
        .log_retire             (stat_if.log_retire),
        .log_index              (stat_if.log_index),
        .main_status            (stat_if.fault_status),
        .main_live              (stat_if.fault_live),
        .main_confirm           (confirm),
        .main_confirm_sensitive (confirm_sensitive),
        .main_react_level       (react_level),
        .main_failover_req_other(failover_req_other),
        .main_error_out         (core_error_out),
        .main_log_we            (log_we),
        .main_log_waddr         (log_waddr),
        .main_log_wvec          (log_wvec),
        .main_log_wtime         (log_wtime),
        .main_log_wseq          (log_wseq),
        .main_log_raddr         (log_raddr),
        .main_log_rvalid        (log_rvalid),
        .main_log_count         (stat_if.log_count),
        .main_log_overflow      (stat_if.log_overflow),
        .main_log_next_seq      (stat_if.log_next_seq),
        .main_state             (core_state),
        .mismatch               (lockstep_mismatch)
    );
  end else begin : g_no_lockstep
    logic unused_state;
    assign unused_state      = ^core_state;
    assign lockstep_mismatch = 1'b0;
  end

  // A core mismatch freezes the error pin and sets the safe state without the core,
  // because the core itself may be the broken part.
  logic error_hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_hold_q <= 1'b0;
    end else if (!lockstep_mismatch) begin
      error_hold_q <= core_error_out;
    end
  end

  assign error_out = lockstep_mismatch ? error_hold_q : core_error_out;

  assign stat_if.react_level = react_level;
  assign irq = react_level.irq;
  assign nmi = react_level.nmi;
  assign reset_req = react_level.reset;
  assign safe_state = react_level.safe || lockstep_mismatch;
  assign failover_req = react_level.failover;

  // Log storage
  wtb_fault_log u_log (
      .clk(clk),
      .rst_n(rst_n),
      .we(log_we),
      .waddr(log_waddr),
      .wvec(log_wvec),
      .wtime(log_wtime),
      .wseq(log_wseq),
      .raddr(log_raddr),
      .rvalid(log_rvalid),
      .rvec(stat_if.log_vec),
      .rtime(stat_if.log_time),
      .rseq(stat_if.log_seq)
  );

  logic unused_inputs;
  assign unused_inputs = ^{sec_time[FRAC_W-1:0], ref_faults & ~REF_MASK};

endmodule

// Fault confirmation, reactions, error pin and log control
//
// A fault is confirmed on the rising edge of its enabled input. The confirmation sets
// the sticky status, shows as a one-cycle pulse and writes one log entry per cycle
// together with the other faults that rose in the same cycle. Reactions are registered
// levels taken from the status, except the failover requests, which follow the live
// enabled inputs. All state sits in one register that can be stored inverted, so a
// lockstep copy of this core keeps a different encoding from the main one.
module wtb_fault_core
  import wtb_pkg::*;
#(
    parameter bit INVERT_STATE = 1'b0,
    localparam int unsigned ERR_PERIOD_W = $bits(cfg_reset().err_period)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  fault_vec_t                     fault_levels,
    input  fault_cfg_t [      FAULT_N-1:0] fault_cfg,
    input  logic       [ ERR_PERIOD_W-1:0] err_period,
    input  logic       [        SEV_W-1:0] err_sev,
    input  logic       [         NS_W-1:0] time_ns,
    input  fault_vec_t                     fault_clear,
    input  logic                           log_retire,
    input  logic       [    LOG_IDX_W-1:0] log_index,
    output fault_vec_t                     status,
    output fault_vec_t                     live,
    output fault_vec_t                     confirm,
    output logic                           confirm_sensitive,
    output react_t                         react_level,
    output logic                           failover_req_other,
    output logic                           error_out,
    output logic                           log_we,
    output logic       [    LOG_IDX_W-1:0] log_waddr,
    output fault_vec_t                     log_wvec,
    output logic       [         NS_W-1:0] log_wtime,
    output logic       [    LOG_SEQ_W-1:0] log_wseq,
    output logic       [    LOG_IDX_W-1:0] log_raddr,
    output logic                           log_rvalid,
    output logic       [      LOG_IDX_W:0] log_count,
    output logic       [    LOG_OVF_W-1:0] log_overflow,
    output logic       [    LOG_SEQ_W-1:0] log_next_seq,
    output logic       [FAULT_STATE_W-1:0] state_out
);

  typedef struct packed {
    fault_vec_t armed;
    fault_vec_t live;
    fault_vec_t confirm;
    logic confirm_sensitive;
    fault_vec_t status;
    react_t react;
    logic failover_other;
    logic [ERR_PERIOD_W-1:0] err_count;
    logic err_level;
    logic [LOG_IDX_W-1:0] rd_ptr;
    logic [LOG_IDX_W:0] count;
    logic [LOG_SEQ_W-1:0] seq;
    logic [LOG_OVF_W-1:0] overflow;
  } state_t;

  localparam state_t STATE_RESET = '0;
  localparam state_t STATE_MASK = INVERT_STATE ? '1 : '0;
  localparam logic [LOG_IDX_W:0] LOG_FULL = (LOG_IDX_W + 1)'(LOG_DEPTH);

  if ($bits(state_t) != FAULT_STATE_W) begin : g_state_width
    $error("FAULT_STATE_W does not match the core state");
  end

  state_t state_q;
  state_t state;
  state_t state_next;

  // Per-fault configuration masks
  fault_vec_t enable_mask;
  fault_vec_t sensitive_mask;
  fault_vec_t irq_mask;
  fault_vec_t nmi_mask;
  fault_vec_t failover_mask;
  fault_vec_t reset_mask;
  fault_vec_t safe_mask;
  fault_vec_t severe_mask;

  always_comb begin
    for (int unsigned i = 0; i < FAULT_N; i++) begin
      enable_mask[i]    = fault_cfg[i].enable;
      sensitive_mask[i] = fault_cfg[i].cfg_sensitive;
      irq_mask[i]       = fault_cfg[i].react.irq;
      nmi_mask[i]       = fault_cfg[i].react.nmi;
      failover_mask[i]  = fault_cfg[i].react.failover;
      reset_mask[i]     = fault_cfg[i].react.reset;
      safe_mask[i]      = fault_cfg[i].react.safe;
      severe_mask[i]    = fault_cfg[i].sev >= err_sev;
    end
  end

  // Confirmation
  fault_vec_t armed;
  fault_vec_t rise;
  fault_vec_t cleared;
  fault_vec_t status_next;

  assign armed = fault_levels & enable_mask;
  assign rise = armed & ~state.armed;

  // A W1C takes effect only once the input is low. It also loses against a confirmation
  // that is still being reported, so a fault pulse shorter than the clear path is never
  // wiped out by a clear aimed at its predecessor.
  assign cleared = fault_clear & ~fault_levels & ~state.confirm;
  assign status_next = rise | (state.status & ~cleared);

  // Reactions
  react_t react_next;
  logic   failover_other_next;

  always_comb begin
    react_next.irq = |(status_next & irq_mask);
    react_next.nmi = |(status_next & nmi_mask);
    react_next.reset = |(status_next & reset_mask);
    react_next.safe = state.react.safe | (|(status_next & safe_mask));
    react_next.failover = |(armed & failover_mask);
    failover_other_next = |(armed & failover_mask & ~(FAULT_N'(1) << F_XC_BAND));
  end

  // Error pin
  logic                    err_run;
  logic                    err_wrap;
  logic [ERR_PERIOD_W-1:0] err_count_next;
  logic                    err_level_next;

  assign err_run  = ~|(status_next & severe_mask) & (err_period != '0);
  assign err_wrap = ({1'b0, state.err_count} + 1'b1) >= {1'b0, err_period};

  always_comb begin
    err_count_next = '0;
    err_level_next = state.err_level;
    if (err_run) begin
      if (err_wrap) begin
        err_level_next = ~state.err_level;
      end else begin
        err_count_next = state.err_count + 1'b1;
      end
    end
  end

  // Log control
  logic log_any;
  logic log_take;
  logic log_retire_take;
  logic log_drop;

  // A retire in a full log frees its slot before the write of the same cycle, so the
  // write goes to the slot being retired and no entry is lost.
  assign log_any = |state.confirm;
  assign log_retire_take = log_retire & (state.count != '0);
  assign log_take = log_any & ((state.count != LOG_FULL) | log_retire_take);
  assign log_drop = log_any & ~log_take;

  always_comb begin
    state_next = state;
    state_next.armed = armed;
    state_next.live = fault_levels;
    state_next.confirm = rise;
    state_next.confirm_sensitive = |(rise & sensitive_mask);
    state_next.status = status_next;
    state_next.react = react_next;
    state_next.failover_other = failover_other_next;
    state_next.err_count = err_count_next;
    state_next.err_level = err_level_next;
    state_next.rd_ptr = state.rd_ptr + LOG_IDX_W'(log_retire_take);
    state_next.count = state.count + (LOG_IDX_W + 1)'(log_take) - (LOG_IDX_W + 1)'(log_retire_take);
    state_next.seq = state.seq + LOG_SEQ_W'(log_take);
    if (log_drop && state.overflow != '1) begin
      state_next.overflow = state.overflow + 1'b1;
    end
  end

  // State register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= STATE_RESET ^ STATE_MASK;
    end else begin
      state_q <= state_next ^ STATE_MASK;
    end
  end

  assign state = state_q ^ STATE_MASK;

  // Outputs
  assign status = state.status;
  assign live = state.live;
  assign confirm = state.confirm;
  assign confirm_sensitive = state.confirm_sensitive;
  assign react_level = state.react;
  assign failover_req_other = state.failover_other;
  assign error_out = state.err_level;

  assign log_we = log_take;
  assign log_waddr = state.rd_ptr + state.count[LOG_IDX_W-1:0];
  assign log_wvec = state.confirm;
  assign log_wtime = time_ns;
  assign log_wseq = state.seq;
  assign log_raddr = state.rd_ptr + log_index;
  assign log_rvalid = {1'b0, log_index} < state.count;
  assign log_count = state.count;
  assign log_overflow = state.overflow;
  assign log_next_seq = state.seq;
  assign state_out = state;

endmodule

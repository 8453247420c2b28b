// Assertions for the fault core, bound to every instance
module wtb_fault_chk
  import wtb_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input fault_vec_t                 fault_levels,
    input fault_cfg_t [  FAULT_N-1:0] fault_cfg,
    input fault_vec_t                 fault_clear,
    input logic                       log_retire,
    input fault_vec_t                 status,
    input fault_vec_t                 confirm,
    input react_t                     react_level,
    input logic                       failover_req_other,
    input logic                       log_we,
    input fault_vec_t                 log_wvec,
    input logic       [LOG_SEQ_W-1:0] log_wseq,
    input logic       [  LOG_IDX_W:0] log_count,
    input logic       [LOG_OVF_W-1:0] log_overflow,
    input logic       [LOG_SEQ_W-1:0] log_next_seq
);

  localparam logic [LOG_IDX_W:0] LOG_FULL = (LOG_IDX_W + 1)'(LOG_DEPTH);
  localparam fault_vec_t OTHER_MASK = ~(fault_vec_t'(1) << F_XC_BAND);

  // Masks of the current set
  fault_vec_t armed;
  fault_vec_t irq_mask;
  fault_vec_t nmi_mask;
  fault_vec_t reset_mask;
  fault_vec_t safe_mask;
  fault_vec_t failover_mask;

  always_comb begin
    for (int unsigned i = 0; i < FAULT_N; i++) begin
      armed[i]         = fault_levels[i] & fault_cfg[i].enable;
      irq_mask[i]      = fault_cfg[i].react.irq;
      nmi_mask[i]      = fault_cfg[i].react.nmi;
      reset_mask[i]    = fault_cfg[i].react.reset;
      safe_mask[i]     = fault_cfg[i].react.safe;
      failover_mask[i] = fault_cfg[i].react.failover;
    end
  end

  // Expected confirmations and the set that judged them
  fault_vec_t armed_q;
  fault_vec_t rise_q;
  fault_vec_t irq_mask_q;
  fault_vec_t nmi_mask_q;
  fault_vec_t reset_mask_q;
  fault_vec_t safe_mask_q;
  logic       checking_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q      <= '0;
      rise_q       <= '0;
      irq_mask_q   <= '0;
      nmi_mask_q   <= '0;
      reset_mask_q <= '0;
      safe_mask_q  <= '0;
      checking_q   <= 1'b0;
    end else begin
      armed_q      <= armed;
      rise_q       <= armed & ~armed_q;
      irq_mask_q   <= irq_mask;
      nmi_mask_q   <= nmi_mask;
      reset_mask_q <= reset_mask;
      safe_mask_q  <= safe_mask;
      checking_q   <= 1'b1;
    end
  end

  logic log_any;
  logic log_retire_take;
  logic log_room;

  assign log_any = |confirm;
  assign log_retire_take = log_retire && log_count != '0;
  assign log_room = log_count != LOG_FULL || log_retire_take;

  // Log counters one cycle on
  logic [LOG_OVF_W-1:0] overflow_q;
  logic [  LOG_IDX_W:0] count_q;
  logic [LOG_SEQ_W-1:0] seq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow_q <= '0;
      count_q    <= '0;
      seq_q      <= '0;
    end else begin
      overflow_q <= log_overflow;
      if (log_any && !log_room && log_overflow != '1) begin
        overflow_q <= log_overflow + 1'b1;
      end
      count_q <= log_count + (LOG_IDX_W + 1)'(log_we) - (LOG_IDX_W + 1)'(log_retire_take);
      seq_q   <= log_next_seq + LOG_SEQ_W'(log_we);
    end
  end

  // Confirmation
  a_confirm_edge :
  assert property (@(posedge clk) disable iff (!rst_n) confirm == rise_q)
  else $error("confirmation is not the rising edge of the enabled input");

  a_status_set :
  assert property (@(posedge clk) disable iff (!rst_n || !checking_q) (status & ~$past(
      status
  ) & ~confirm) == '0)
  else $error("status set without a confirmation");

  a_status_confirm :
  assert property (@(posedge clk) disable iff (!rst_n) (confirm & ~status) == '0)
  else $error("confirmed fault without status");

  a_status_sticky :
  assert property (@(posedge clk) rst_n |=> (~status & $past(status & fault_levels)) == '0)
  else $error("status cleared while its input was high");

  a_status_clear :
  assert property (@(posedge clk) rst_n |=> (~status & $past(status & ~fault_clear)) == '0)
  else $error("status cleared without a W1C");

  // A W1C never wins against the confirmation being reported
  a_status_confirm_hold :
  assert property (@(posedge clk) rst_n |=> (~status & $past(confirm)) == '0)
  else $error("status of a confirmation cleared in its confirmation cycle");

  // Log: one entry per cycle with a confirmation, or one overflow count
  a_log_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_any && log_room |-> log_we && log_wvec == confirm && log_wseq == log_next_seq)
  else $error("confirmation not logged");

  a_log_source :
  assert property (@(posedge clk) disable iff (!rst_n) log_we |-> log_any)
  else $error("log entry without a confirmation");

  a_log_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checking_q) log_overflow == overflow_q)
  else $error("overflow count does not follow the dropped entries");

  a_log_count :
  assert property (@(posedge clk) disable iff (!rst_n || !checking_q) log_count == count_q)
  else $error("log count does not follow writes and retires");

  a_log_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= LOG_FULL)
  else $error("log count above the depth");

  a_log_seq :
  assert property (@(posedge clk) disable iff (!rst_n || !checking_q) log_next_seq == seq_q)
  else $error("sequence number does not follow the writes");

  // Reactions within 2 ref cycles of the confirmation
  a_react_irq :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(confirm & irq_mask_q) |-> ##[0:2] react_level.irq)
  else $error("irq late");

  a_react_nmi :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(confirm & nmi_mask_q) |-> ##[0:2] react_level.nmi)
  else $error("nmi late");

  a_react_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(confirm & reset_mask_q) |-> ##[0:2] react_level.reset)
  else $error("reset request late");

  a_react_safe :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(confirm & safe_mask_q) |-> ##[0:2] react_level.safe)
  else $error("safe state late");

  a_react_failover :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(armed & failover_mask) |=> ##[0:1] react_level.failover)
  else $error("failover request late");

  a_react_failover_other :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(armed & failover_mask & OTHER_MASK) |=> ##[0:1] failover_req_other)
  else $error("failover request without the band fault late");

  // The failover request follows the live inputs, so it also falls without software
  a_failover_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(|(armed & failover_mask)) |=> !react_level.failover)
  else $error("failover request held without a live input");

  a_failover_other_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(|(armed & failover_mask & OTHER_MASK)) |=> !failover_req_other)
  else $error("failover request without the band fault held without a live input");

  // Safe state holds until reset
  a_safe_hold :
  assert property (@(posedge clk) rst_n && react_level.safe |=> react_level.safe)
  else $error("safe state fell without reset");

endmodule

bind wtb_fault_core wtb_fault_chk u_fault_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fault_levels(fault_levels),
    .fault_cfg(fault_cfg),
    .fault_clear(fault_clear),
    .log_retire(log_retire),
    .status(status),
    .confirm(confirm),
    .react_level(react_level),
    .failover_req_other(failover_req_other),
    .log_we(log_we),
    .log_wvec(log_wvec),
    .log_wseq(log_wseq),
    .log_count(log_count),
    .log_overflow(log_overflow),
    .log_next_seq(log_next_seq)
);

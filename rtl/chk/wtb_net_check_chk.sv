// Assertions of the network checks
module wtb_net_check_chk
  import wtb_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic       [SLOT_TICKS_LOG2-1:0]                tick_in_slot,
    input logic                                            eval_start,
    input logic                                            stage1_q,
    input logic                                            stage2_q,
    input logic                                            stage3_q,
    input logic                                            nr_included,
    input logic                                            included,
    input logic       [      NET_DEV_W-1:0]                nr_dev_q,
    input logic       [      NET_DEV_W-1:0]                pn_dev_q,
    input net_state_e                                      state,
    input logic                                            eval,
    input logic       [      NET_KINDS-1:0][NET_DEV_W-1:0] nr_val,
    input logic       [      NET_KINDS-1:0][NET_DEV_W-1:0] pn_val,
    input logic       [      NET_KINDS-1:0]                nr_conf,
    input logic       [      NET_KINDS-1:0]                pn_conf,
    input logic                                            inj_valid,
    input logic                                            inj_ready,
    input logic                                            inj_done
);

  localparam logic [SLOT_TICKS_LOG2-1:0] EVAL_PULSE_TICK = SLOT_TICKS_LOG2'(16);
  localparam logic signed [NET_DEV_W-1:0] DEV_HIGH = NET_DEV_W'((1 << 24) - 1);

  // Evaluation pipeline, in the detector's cycles
  a_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n)
      eval_start |=> stage1_q ##1 stage2_q ##1 stage3_q)
  else $error("ASSERTION FAILED: network evaluation pipeline broken");

  // Tick 16 comes once a slot, so this also bounds the evaluations to one per slot
  a_eval_position :
  assert property (@(posedge clk) disable iff (!rst_n) eval |-> tick_in_slot == EVAL_PULSE_TICK)
  else $error("ASSERTION FAILED: network evaluation away from the detector's cycle");

  a_eval_every_slot :
  assert property (@(posedge clk) disable iff (!rst_n) stage3_q && (state != NET_OFF) |=> eval)
  else $error("ASSERTION FAILED: network evaluation missing");

  // Slot deviations
  a_excluded_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage1_q && !included |=> (pn_dev_q == '0) && (nr_included || (nr_dev_q == '0)))
  else $error("ASSERTION FAILED: excluded slot with a deviation");

  a_pn_within_nr :
  assert property (@(posedge clk) disable iff (!rst_n) included |-> nr_included)
  else $error("ASSERTION FAILED: PN slot counted without its NR slot");

  a_saturation :
  assert property (@(posedge clk) disable iff (!rst_n) ($signed(
      nr_dev_q
  ) <= DEV_HIGH) && ($signed(
      nr_dev_q
  ) >= -DEV_HIGH) && ($signed(
      pn_dev_q
  ) <= DEV_HIGH) && ($signed(
      pn_dev_q
  ) >= -DEV_HIGH))
  else $error("ASSERTION FAILED: slot deviation beyond its saturation");

  // Off state: no evaluation, no confirmation, values zero
  a_off_no_eval :
  assert property (@(posedge clk) disable iff (!rst_n) eval |-> $past(state != NET_OFF))
  else $error("ASSERTION FAILED: network evaluation in the off state");

  a_off_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      state == NET_OFF
  ) |-> (nr_conf == '0) && (pn_conf == '0) && (nr_val == '0) && (pn_val == '0))
  else $error("ASSERTION FAILED: network confirmation or value in the off state");

  // Self-test: one answer per taken injection, confirmations untouched
  a_inj_result :
  assert property (@(posedge clk) disable iff (!rst_n) inj_valid && inj_ready |=> inj_done)
  else $error("ASSERTION FAILED: network injection without its answer");

  a_inj_result_cause :
  assert property (@(posedge clk) disable iff (!rst_n) inj_done |-> $past(inj_valid && inj_ready))
  else $error("ASSERTION FAILED: network answer without its injection");

  a_inj_no_conf_change :
  assert property (@(posedge clk) disable iff (!rst_n) inj_valid && inj_ready |=> $stable(
      nr_conf
  ) && $stable(
      pn_conf
  ))
  else $error("ASSERTION FAILED: network injection changed a confirmation");

endmodule

bind wtb_net_check wtb_net_check_chk u_net_check_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .tick_in_slot(tick_in_slot),
    .eval_start  (eval_start),
    .stage1_q    (stage1_q),
    .stage2_q    (stage2_q),
    .stage3_q    (stage3_q),
    .nr_included (nr_included),
    .included    (included),
    .nr_dev_q    (nr_dev_q),
    .pn_dev_q    (pn_dev_q),
    .state       (vote.state),
    .eval        (vote.eval),
    .nr_val      (vote.nr_val),
    .pn_val      (vote.pn_val),
    .nr_conf     (vote.nr_conf),
    .pn_conf     (vote.pn_conf),
    .inj_valid   (inj_valid),
    .inj_ready   (inj_ready),
    .inj_done    (inj_done)
);

// Assertions for the clk_ref part of the deviation detector
module wtb_detector_chk
  import wtb_pkg::*;
#(
    parameter int unsigned HIST_IDX_W = 6,
    parameter int unsigned HIST_CNT_W = 7
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [ACT_CODE_W-1:0] act_code,
    input logic                  ref_gap,
    input logic                  sys_in_reset,
    input logic                  activity_masked,
    input logic                  lost_sys_q,
    input logic                  sys_reload,
    input logic                  slot_edge,
    input logic                  eval_start,
    input logic                  slot_counted,
    input logic                  stage1_q,
    input logic                  stage2_q,
    input logic                  stage3_q,
    input logic                  eval_q,
    input logic [     DEV_W-1:0] slot_dev_q,
    input logic [HIST_IDX_W-1:0] write_index_q,
    input logic [HIST_IDX_W-1:0] read_fast,
    input logic [HIST_IDX_W-1:0] read_slow,
    input logic [HIST_CNT_W-1:0] fill_q,
    input logic [HIST_CNT_W-1:0] fast_slots,
    input logic [HIST_CNT_W-1:0] slow_slots,
    input logic                  inj_valid,
    input logic                  inj_ready,
    input logic [           1:0] inj_check,
    input logic [     DEV_W-1:0] inj_value,
    input logic                  inj_done,
    input logic [           2:0] faults
);

  // Lost clk_sys: two equal samples outside a sys reset and a declared clk_ref gap give the
  // flag in the next cycle, which is the fourth reference edge after clk_sys stops
  a_lost_sys_timing :
  assert property (@(posedge clk) disable iff (!rst_n) !activity_masked && !ref_gap && $past(
      rst_n
  ) && (act_code == $past(
      act_code
  )) |=> lost_sys_q);

  a_no_lost_sys_across_gap :
  assert property (@(posedge clk) disable iff (!rst_n) ref_gap |=> !lost_sys_q);

  a_lost_sys_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      lost_sys_q
  ) |-> $past(
      act_code
  ) == $past(
      act_code, 2
  ));

  a_no_lost_sys_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) sys_in_reset |=> !lost_sys_q);

  a_reload_four_ticks :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(sys_reload) |-> sys_reload [* 4]);

  // Evaluation pipeline, one evaluation per slot
  a_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n)
      eval_start |=> stage1_q ##1 stage2_q ##1 stage3_q ##1 eval_q);

  // Cycles since the last evaluation, saturating
  localparam int unsigned GAP_W = 11;
  logic [GAP_W-1:0] eval_gap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eval_gap_q <= '1;
    end else if (eval_q) begin
      eval_gap_q <= '0;
    end else if (eval_gap_q != '1) begin
      eval_gap_q <= eval_gap_q + GAP_W'(1);
    end
  end

  a_eval_once_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) eval_q |-> eval_gap_q >= GAP_W'(1000));

  a_uncounted_slot_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      eval_start && !slot_counted |=> slot_dev_q == '0);

  a_no_eval_at_slot_edge :
  assert property (@(posedge clk) disable iff (!rst_n) slot_edge |-> !stage1_q && !stage2_q);

  // History index bounds
  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q <= HIST_CNT_W'(HIST_DEPTH));

  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fast_slots != '0) && (fast_slots <= HIST_CNT_W'(HIST_DEPTH)) &&
      (slow_slots != '0) && (slow_slots <= HIST_CNT_W'(HIST_DEPTH)));

  a_read_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage1_q |-> (HIST_IDX_W'(write_index_q - read_fast) == HIST_IDX_W'(fast_slots)) &&
      (HIST_IDX_W'(write_index_q - read_slow) == HIST_IDX_W'(slow_slots)));

  // Self-test port: request held until taken, result next cycle, faults untouched
  a_inj_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      inj_valid && !inj_ready |=> inj_valid && $stable(
      inj_value
  ) && $stable(
      inj_check
  ));

  a_inj_result :
  assert property (@(posedge clk) disable iff (!rst_n) inj_valid && inj_ready |=> inj_done);

  a_inj_result_cause :
  assert property (@(posedge clk) disable iff (!rst_n) inj_done |-> $past(inj_valid && inj_ready));

  a_inj_no_fault_change :
  assert property (@(posedge clk) disable iff (!rst_n) inj_valid && inj_ready |=> $stable(faults));

endmodule

bind wtb_detector wtb_detector_chk #(
    .HIST_IDX_W(HIST_IDX_W),
    .HIST_CNT_W(HIST_CNT_W)
) u_detector_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .act_code       (snap.act_code),
    .ref_gap        (snap.ref_gap),
    .sys_in_reset   (snap.sys_in_reset),
    .activity_masked(activity_masked),
    .lost_sys_q     (lost_sys_q),
    .sys_reload     (sys_reload),
    .slot_edge      (slot_edge),
    .eval_start     (eval_start),
    .slot_counted   (slot_counted),
    .stage1_q       (stage1_q),
    .stage2_q       (stage2_q),
    .stage3_q       (stage3_q),
    .eval_q         (eval_q),
    .slot_dev_q     (slot_dev_q),
    .write_index_q  (write_index_q),
    .read_fast      (read_index[0]),
    .read_slow      (read_index[1]),
    .fill_q         (fill_q),
    .fast_slots     (fast_slots),
    .slow_slots     (slow_slots),
    .inj_valid      (inj_valid),
    .inj_ready      (inj_ready),
    .inj_check      (inj_check),
    .inj_value      (inj_value),
    .inj_done       (inj_done),
    .faults         (cmp_fault)
);

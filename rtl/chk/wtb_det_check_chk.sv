// Assertions for one detector check
module wtb_det_check_chk
  import wtb_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                cmp_valid,
    input logic                cmp_selftest,
    input logic [   DEV_W-1:0] cmp_value,
    input logic [   THR_W-1:0] thr_on,
    input logic [   THR_W-1:0] thr_off,
    input logic [  NOFM_W-1:0] confirm_n,
    input logic [  NOFM_W-1:0] confirm_m,
    input logic                fault,
    input logic [NOFM_MAX-1:0] over_hist_q,
    input logic [NOFM_MAX-2:0] under_hist_q,
    input logic                selftest_done
);

  // Own view of the value against the thresholds
  logic signed [DEV_W:0] value;
  logic        [DEV_W:0] magnitude;
  logic                  over;
  logic                  under;
  logic                  evaluation;

  assign value      = $signed({cmp_value[DEV_W-1], cmp_value});
  assign magnitude  = (value < 0) ? (DEV_W + 1)'(-value) : (DEV_W + 1)'(value);
  assign over       = magnitude > (DEV_W + 1)'(thr_on);
  assign under      = magnitude < (DEV_W + 1)'(thr_off);
  assign evaluation = cmp_valid && !cmp_selftest;

  // Shadow histories of evaluations only
  logic        [NOFM_MAX-1:0] shadow_over_q;
  logic        [NOFM_MAX-1:0] shadow_under_q;
  logic        [NOFM_MAX-1:0] over_next;
  logic        [NOFM_MAX-1:0] under_next;
  logic        [NOFM_MAX-1:0] mask;
  int unsigned                over_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_over_q  <= '0;
      shadow_under_q <= '0;
    end else if (evaluation) begin
      shadow_over_q  <= over_next;
      shadow_under_q <= under_next;
    end
  end

  assign over_next  = {shadow_over_q[NOFM_MAX-2:0], over};
  assign under_next = {shadow_under_q[NOFM_MAX-2:0], under};
  assign mask       = (confirm_m >= NOFM_W'(NOFM_MAX)) ? '1 : NOFM_MAX'((1 << confirm_m) - 1);
  assign over_count = $countones(over_next & mask);

  // No fault without N of the last M evaluations over the on-threshold
  a_confirm_needs_n_of_m :
  assert property (@(posedge clk) disable iff (!rst_n)
      evaluation && !fault && (over_count < 32'(confirm_n)) |=> !fault);

  // A set fault clears only after M evaluations under the off-threshold
  a_clear_needs_m_under :
  assert property (@(posedge clk) disable iff (!rst_n)
      evaluation && fault && ((under_next & mask) != mask) |=> fault);

  // Self-test compares and idle cycles leave the fault and the histories alone
  a_fault_only_at_evaluation :
  assert property (@(posedge clk) disable iff (!rst_n) !evaluation |=> $stable(
      fault
  ) && $stable(
      over_hist_q
  ) && $stable(
      under_hist_q
  ));

  a_selftest_result :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_valid && cmp_selftest |=> selftest_done);

endmodule

bind wtb_det_check wtb_det_check_chk u_det_check_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cmp_valid    (cmp_valid),
    .cmp_selftest (cmp_selftest),
    .cmp_value    (cmp_value),
    .thr_on       (thr_on),
    .thr_off      (thr_off),
    .confirm_n    (confirm_n),
    .confirm_m    (confirm_m),
    .fault        (fault),
    .over_hist_q  (over_hist_q),
    .under_hist_q (under_hist_q),
    .selftest_done(selftest_done)
);

// Assertions of the discipline servo
module wtb_servo_chk
  import wtb_pkg::*;
#(
    parameter int unsigned DEPTH       = TRIM_HIST_DEPTH,
    parameter int unsigned AGE_W       = $clog2(DEPTH + 1),
    parameter int unsigned ADDR_W      = $clog2(DEPTH),
    parameter int unsigned BASE_CORR_W = 48,
    parameter int unsigned HOLD_CORR_W = 32
) (
    input logic                          clk,
    input logic                          rst_n,
    input trim_t                         trim,
    input trim_t                         limit,
    input trim_t                         trim_q,
    input logic                          servo_on,
    input logic                          holdover,
    input logic                          absorb,
    input logic                          feed_apply,
    input logic                          apply,
    input logic                          sec_distrusted,
    input logic                          leave,
    input logic                          restore,
    input logic        [      AGE_W-1:0] reach,
    input logic        [      AGE_W-1:0] hist_count,
    input logic        [     ADDR_W-1:0] hist_write_index,
    input logic        [     ADDR_W-1:0] hist_read_index,
    input logic                          base_corr_valid,
    input logic signed [BASE_CORR_W-1:0] base_corr,
    input logic                          hold_corr_valid,
    input logic signed [HOLD_CORR_W-1:0] hold_corr
);

  // Trim within the clamp
  a_trim_clamp :
  assert property (@(posedge clk) disable iff (!rst_n) (trim <= limit) && (trim >= -limit))
  else $error("ASSERTION FAILED: trim %0d outside the clamp %0d", trim, limit);

  // The loop moves the trim only at a load, at the feed-forward or at the apply tick
  a_trim_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      servo_on && !absorb && !feed_apply && !apply |=> $stable(
      trim_q
  ))
  else $error("ASSERTION FAILED: trim changed outside its update cycles");

  // Held while the vote distrusts the secondary, apart from load shifts and a restore
  a_distrust_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sec_distrusted && servo_on && !absorb && !feed_apply && !restore |=> $stable(
      trim_q
  ))
  else $error("ASSERTION FAILED: trim changed while the secondary is distrusted");

  // Frozen in holdover, apart from load shifts and the slot that leaves it
  a_holdover_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      holdover && servo_on && !absorb && !feed_apply && !(apply && leave) |=> $stable(
      trim_q
  ))
  else $error("ASSERTION FAILED: trim changed in holdover");

  // History pointers and restore depth
  a_hist_write_index :
  assert property (@(posedge clk) disable iff (!rst_n) hist_write_index < ADDR_W'(DEPTH))
  else $error("ASSERTION FAILED: history write index %0d", hist_write_index);

  a_hist_read_index :
  assert property (@(posedge clk) disable iff (!rst_n) hist_read_index < ADDR_W'(DEPTH))
  else $error("ASSERTION FAILED: history read index %0d", hist_read_index);

  a_hist_count :
  assert property (@(posedge clk) disable iff (!rst_n) hist_count <= AGE_W'(DEPTH))
  else $error("ASSERTION FAILED: history count %0d", hist_count);

  a_restore_reach :
  assert property (@(posedge clk) disable iff (!rst_n)
      restore |-> (reach != '0) && (reach <= hist_count))
  else $error("ASSERTION FAILED: restore reaches %0d entries of %0d", reach, hist_count);

  // Base correction, then the bundle fields one cycle later with the same amount
  a_corr_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) base_corr_valid |=> !base_corr_valid)
  else $error("ASSERTION FAILED: base correction longer than one cycle");

  a_hold_follows :
  assert property (@(posedge clk) disable iff (!rst_n) base_corr_valid |=> hold_corr_valid)
  else $error("ASSERTION FAILED: hold_corr_valid did not follow the base correction");

  a_hold_source :
  assert property (@(posedge clk) disable iff (!rst_n) hold_corr_valid |-> $past(base_corr_valid))
  else $error("ASSERTION FAILED: hold_corr_valid without a base correction");

  a_hold_amount :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_corr_valid |-> (BASE_CORR_W'(hold_corr) <<< 16) == $past(
      base_corr
  ))
  else $error("ASSERTION FAILED: hold_corr differs from the base correction");

endmodule

bind wtb_servo wtb_servo_chk u_servo_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .trim            (trim),
    .limit           (limit),
    .trim_q          (trim_q),
    .servo_on        (servo_on),
    .holdover        (holdover_q),
    .absorb          (absorb),
    .feed_apply      (feed_apply_q),
    .apply           (apply),
    .sec_distrusted  (sec_distrusted),
    .leave           (leave_q),
    .restore         (restore),
    .reach           (reach_q),
    .hist_count      (hist_count),
    .hist_write_index(u_hist.write_q),
    .hist_read_index (u_hist.read_index),
    .base_corr_valid (base_corr_valid),
    .base_corr       (base_corr),
    .hold_corr_valid (hold_corr_valid),
    .hold_corr       (hold_corr)
);

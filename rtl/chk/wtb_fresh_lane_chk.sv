// Assertions of a freshness checker lane: the rotation never skips a channel
module wtb_fresh_lane_chk
  import wtb_fresh_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic [   FRESH_LANE_IDX_W-1:0] rotation_q,
    input logic [FRESH_LANE_CHANNELS-1:0] take,
    input logic [FRESH_LANE_CHANNELS-1:0] wb_valid,
    input logic [   FRESH_LANE_IDX_W-1:0] s3_index_q,
    input logic                           s3_valid_q,
    input logic                           s3_broken_q,
    input logic                           s3_suspended_q
);

  // Attempts start one cycle after the reset ends, so a multi-cycle property never starts on
  // the edge at which the reset is released.
  logic settled_q;

  always_ff @(posedge clk) settled_q <= rst_n;

  property rotation_steps_by_one;
    @(posedge clk) disable iff (!rst_n || !settled_q) ##1 rotation_q == $past(
        rotation_q
    ) + 1'b1;
  endproperty

  property one_visit;
    @(posedge clk) disable iff (!rst_n || !settled_q) $onehot(
        take
    );
  endproperty

  property one_writeback;
    @(posedge clk) disable iff (!rst_n || !settled_q) $onehot0(
        wb_valid
    );
  endproperty

  property writeback_three_behind;
    @(posedge clk) disable iff (!rst_n || !settled_q) s3_valid_q |-> s3_index_q == rotation_q - 2'd3;
  endproperty

  // The write-back stage takes its reset values
  a_reset_state :
  assert property (@(posedge clk) !rst_n |=> !s3_valid_q && !s3_broken_q && !s3_suspended_q)
  else $error("ASSERTION FAILED: write-back stage not cleared by the reset");

  a_rotation_steps_by_one :
  assert property (rotation_steps_by_one)
  else $error("ASSERTION FAILED: rotation skipped a channel");
  a_one_visit :
  assert property (one_visit)
  else $error("ASSERTION FAILED: not exactly one channel visited");
  a_one_writeback :
  assert property (one_writeback)
  else $error("ASSERTION FAILED: more than one write-back");
  a_writeback_three_behind :
  assert property (writeback_three_behind)
  else $error("ASSERTION FAILED: write-back not three cycles after its visit");

endmodule

bind wtb_fresh_lane wtb_fresh_lane_chk u_fresh_lane_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .rotation_q(rotation_q),
    .take      (take),
    .wb_valid  (wb_valid),
    .s3_index_q(s3_index_q),
    .s3_valid_q(s3_valid_q),
    .s3_broken_q(s3_broken_q),
    .s3_suspended_q(s3_suspended_q)
);

// Assertions for the lost clk_ref check
module wtb_lost_ref_chk
  import wtb_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       tick,
    input logic       ref_in_reset,
    input logic [6:0] limit,
    input logic       startup,
    input logic       clear,
    input logic       stalled_q,
    input logic       lost_q
);

  // Own count of idle cycles since the last tick or ref reset
  localparam int unsigned GAP_W = 7;
  logic [GAP_W-1:0] gap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else if (tick || ref_in_reset) begin
      gap_q <= '0;
    end else if (gap_q != '1) begin
      gap_q <= gap_q + GAP_W'(1);
    end
  end

  // Stalled exactly when no tick came for the limit
  a_stall_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n) stalled_q == (gap_q >= GAP_W'($past(
      limit
  ))));

  // Detection bound independent of the programmed value
  a_lost_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      startup
  ) && gap_q > GAP_W'(LOST_REF_LIMIT_MAX) |-> stalled_q && lost_q);

  // A clk_ref that never starts after a reset is still caught
  a_lost_at_startup :
  assert property (@(posedge clk) disable iff (!rst_n) gap_q > GAP_W'(96) |-> stalled_q && lost_q);

  a_lost_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) lost_q && !clear |=> lost_q);

  a_stall_sets_lost :
  assert property (@(posedge clk) disable iff (!rst_n) stalled_q |-> lost_q);

  a_limit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      startup ? (limit == 7'd96) : ((limit >= 7'(LOST_REF_LIMIT_MIN)) && (limit <= 7'(LOST_REF_LIMIT_MAX))));

endmodule

bind wtb_lost_ref wtb_lost_ref_chk u_lost_ref_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .tick        (tick.tick),
    .ref_in_reset(tick.ref_in_reset),
    .limit       (limit),
    .startup     (startup_q),
    .clear       (clear),
    .stalled_q   (stalled_q),
    .lost_q      (lost_q)
);

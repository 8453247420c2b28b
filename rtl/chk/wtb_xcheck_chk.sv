// Assertions of the cross-check
module wtb_xcheck_chk
  import wtb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic snap_valid,
    input logic pair,
    input logic restart,
    input logic band_fault,
    input logic missing_fault,
    input logic offset_valid,
    input logic selftest_take
);

  localparam int unsigned MISS_W = 8;

  // The band fault moves only with a pair or a restart
  a_band_source :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      band_fault
  ) |-> $past(
      pair
  ) || $past(
      restart
  ))
  else $error("ASSERTION FAILED: band fault changed without a pair");

  a_restart_clears :
  assert property (@(posedge clk) disable iff (!rst_n) restart |=> !band_fault)
  else $error("ASSERTION FAILED: restart did not clear the band fault");

  // The servo sees only usable pairs, one cycle after their compare
  a_offset_valid :
  assert property (@(posedge clk) disable iff (!rst_n) offset_valid |-> $past(pair))
  else $error("ASSERTION FAILED: offset valid without a pair");

  // A self-test compare never shares a cycle with a pair
  a_selftest_alone :
  assert property (@(posedge clk) disable iff (!rst_n) selftest_take |-> !pair)
  else $error("ASSERTION FAILED: self-test compare met a pair");

  // Missing pair only once 20 ticks have passed without one (the count starts at zero
  // in the cycle after the pair)
  logic [MISS_W-1:0] since_q;

  always_ff @(posedge clk) begin
    if (!rst_n || snap_valid) begin
      since_q <= '0;
    end else if (since_q != '1) begin
      since_q <= since_q + 1'b1;
    end
  end

  a_missing_late :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      missing_fault
  ) |-> since_q >= MISS_W'(MISSING_PAIR_TICKS))
  else $error("ASSERTION FAILED: missing pair raised early");

endmodule

bind wtb_xcheck wtb_xcheck_chk u_xcheck_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .snap_valid   (snap_in.snap_valid),
    .pair         (pair_q),
    .restart      (restart),
    .band_fault   (band_fault),
    .missing_fault(missing_fault),
    .offset_valid (offset_valid),
    .selftest_take(test_take)
);

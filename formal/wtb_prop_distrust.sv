// Secondary distrust as the failover controller must obey it, live or held over a clk_ref outage
module wtb_prop_distrust
  import wtb_pkg::*;
#(
    localparam int unsigned SLOW_WIN_W = $bits(cfg_reset().det_slow_win),
    localparam int unsigned HOLD_EXTRA_SLOTS = 2,
    localparam int unsigned HOLD_W = WIN_LOG2_MAX - WIN_LOG2_MIN + 2
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  tick,
    input  logic                  tick_valid,
    input  logic                  tick_slot,
    input  logic                  ref_down,
    input  logic                  sec_distrusted,
    input  logic [SLOW_WIN_W-1:0] slow_win,
    output logic                  distrust
);

  // Hold length after an outage in observed slot ticks with a valid bundle, 2^(W-10) + 2 with
  // W the slow window, and W = 16 when it is out of range
  logic [HOLD_W-1:0] hold_slots;

  always_comb begin
    if (slow_win < SLOW_WIN_W'(WIN_LOG2_MIN) || slow_win > SLOW_WIN_W'(WIN_LOG2_MAX)) begin
      hold_slots = HOLD_W'((1 << (WIN_LOG2_MAX - WIN_LOG2_MIN)) + HOLD_EXTRA_SLOTS);
    end else begin
      hold_slots = (HOLD_W'(1) << (slow_win - SLOW_WIN_W'(WIN_LOG2_MIN))) +
          HOLD_W'(HOLD_EXTRA_SLOTS);
    end
  end

  // An outage holds the level of the cycle in which it is first seen, and the live level adds
  // to it until the hold has passed. An outage inside the hold of the last one keeps what that
  // hold stood for, because clk_ref has not voted again in between.
  logic              down_q;
  logic              held_q;
  logic [HOLD_W-1:0] hold_left_q;
  logic              hold_before;
  logic              held;

  assign hold_before = (hold_left_q != '0) && held_q;
  assign held        = (ref_down && !down_q) ? (sec_distrusted || hold_before) : held_q;
  assign distrust    = sec_distrusted || ((ref_down || hold_left_q != '0) && held);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      down_q      <= 1'b0;
      held_q      <= 1'b0;
      hold_left_q <= '0;
    end else begin
      down_q <= ref_down;
      held_q <= held;
      if (ref_down) begin
        hold_left_q <= hold_slots;
      end else if (tick && tick_valid && tick_slot && hold_left_q != '0) begin
        hold_left_q <= hold_left_q - 1'b1;
      end
    end
  end

endmodule

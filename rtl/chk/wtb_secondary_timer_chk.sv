// Assertions of the secondary timer
module wtb_secondary_timer_chk
  import wtb_pkg::*;
(
    input logic             clk_ref,
    input logic             rst_n,
    input logic      [11:0] n_q,
    input logic             valid2_q,
    input time_t            time2_q,
    input logic             next_valid,
    input time_t            next_sec_time,
    input time_t            next_sec_next,
    input logic             next_op_apply,
    input logic             next_op_ack,
    input logic             slew_run_q,
    input logic             op_request,
    input logic             sys_in_reset,
    input op_t              op,
    input logic             step_take,
    input logic             corr_take,
    input time_t            corr_adjust,
    input tick_num_t        tick_low,
    input logic             base_load,
    input logic             follow_now,
    input logic             reseed_now,
    input logic             reseed_due_q,
    input snap_t            snap,
    input logic             valid1_q,
    input logic             valid1_out_q,
    input logic             sec_valid
);

  localparam int unsigned N_LIMIT = 2 ** 11;
  localparam time_t HALF_RANGE = time_t'(1) << (TIME_W - 1);
  localparam logic signed [63:0] SLEW_LIMIT = 64'sd2147483648;

  // Rebase keeps the multiplier operand small
  property n_below_limit;
    @(posedge clk_ref) disable iff (!rst_n) n_q < 12'(N_LIMIT);
  endproperty

  assert property (n_below_limit)
  else $error("ASSERTION FAILED: secondary tick distance n reached 2^11");

  // Consecutive valid values never go backward (modulo 2^96). A step of 2^63 ns or more
  // looks like a decrease in modulo arithmetic, so the tick a step lands on is left out.
  // A base correction may move time back, so its amount is taken out before the compare.
  // The first value after a follow is left out too, because the follow takes back all the
  // drift that the distrusted secondary gathered before it.
  property time_never_decreases;
    @(posedge clk_ref) disable iff (!rst_n) valid2_q && $past(
        valid2_q
    ) && !$past(
        step_take
    ) && !$past(
        follow_now, 2
    ) && $past(
        rst_n
    ) |-> (time2_q - $past(
        time2_q
    ) - $past(
        corr_adjust
    )) < HALF_RANGE;
  endproperty

  assert property (time_never_decreases)
  else $error("ASSERTION FAILED: secondary time decreased");

  // The bundle of tick k+1 carries what the bundle of tick k sent as next
  property bundle_chain;
    @(posedge clk_ref) disable iff (!rst_n) next_valid && $past(
        next_valid
    ) && $past(
        rst_n
    ) |-> next_sec_time == $past(
        next_sec_next
    );
  endproperty

  assert property (bundle_chain)
  else $error("ASSERTION FAILED: secondary bundle does not continue the previous sec_next");

  // A follow shifts the valid pipeline on and feeds it a valid value
  property follow_keeps_valid;
    @(posedge clk_ref) disable iff (!rst_n) follow_now |=> valid1_q && (valid2_q == $past(
        valid1_q
    )) && (valid1_out_q == $past(
        valid2_q
    )) && (sec_valid == $past(
        valid1_out_q
    ));
  endproperty

  assert property (follow_keeps_valid)
  else $error("ASSERTION FAILED: secondary follow dropped valid");

  // A reseed takes only a source that is valid and up to date, and the cross-check sees
  // no secondary value while the reseed waits for one
  property reseed_from_fresh_source;
    @(posedge clk_ref) disable iff (!rst_n) reseed_now |-> snap.src_valid && !snap.src_stale;
  endproperty

  property no_value_while_due;
    @(posedge clk_ref) disable iff (!rst_n) reseed_due_q |-> !sec_valid;
  endproperty

  assert property (reseed_from_fresh_source)
  else $error("ASSERTION FAILED: secondary reseeded from a stale or missing source");
  assert property (no_value_while_due)
  else $error("ASSERTION FAILED: secondary value valid while a reseed is due");

  // A seed, reseed or follow takes a pair only if its tick is at least three ticks after
  // the tick on which the newest step or correction lands, which is three ticks after the
  // cycle that took it. For a pair a ticks old that means none taken in the last a + 5
  // cycles. Bit d - 1 of the history is set when one was taken d cycles ago.
  localparam int unsigned JUMP_HIST = 2 ** TICK_CNT_W + 5;
  logic      [JUMP_HIST-1:0] jump_hist_q;
  tick_num_t                 pair_age;

  always_ff @(posedge clk_ref) begin
    if (!rst_n) begin
      jump_hist_q <= '0;
    end else begin
      jump_hist_q <= {jump_hist_q[JUMP_HIST-2:0], step_take || corr_take};
    end
  end

  assign pair_age = tick_low - snap.tick;

  property load_clear_of_jumps;
    @(posedge clk_ref) disable iff (!rst_n) base_load |->
        (jump_hist_q & ((JUMP_HIST'(1) << (pair_age + 5)) - 1'b1)) == '0;
  endproperty

  assert property (load_clear_of_jumps)
  else $error("ASSERTION FAILED: secondary took a pair too close to a step or correction");

  // One apply tick per request, and none while a slew runs
  property apply_one_tick;
    @(posedge clk_ref) disable iff (!rst_n) next_op_apply |=> !next_op_apply;
  endproperty

  property no_request_while_slewing;
    @(posedge clk_ref) disable iff (!rst_n) op_request && (op.kind != OP_NONE) |-> !slew_run_q;
  endproperty

  property slew_amount_in_range;
    @(posedge clk_ref) disable iff (!rst_n) op_request && (op.kind == OP_SLEW) |->
        (op.amount <= SLEW_LIMIT) && (op.amount >= -SLEW_LIMIT);
  endproperty

  // op_ack, the toggle seen, changes in the bundle that carries op_apply, or one cycle after a
  // dropped request (OP_NONE, or any while clk_ref sees the clk_sys reset), and never otherwise
  property ack_moves_with_apply;
    @(posedge clk_ref) disable iff (!rst_n) $past(rst_n) && $changed(next_op_ack) |->
        next_op_apply || $past(op_request && ((op.kind == OP_NONE) || sys_in_reset));
  endproperty

  property apply_moves_ack;
    @(posedge clk_ref) disable iff (!rst_n) $past(rst_n) && next_op_apply |-> $changed(next_op_ack);
  endproperty

  assert property (apply_one_tick)
  else $error("ASSERTION FAILED: secondary op_apply longer than one tick");
  assert property (ack_moves_with_apply)
  else $error("ASSERTION FAILED: secondary op_ack changed without op_apply or a dropped request");
  assert property (apply_moves_ack)
  else $error("ASSERTION FAILED: secondary op_apply without a new op_ack");
  assert property (no_request_while_slewing)
  else $error("ASSERTION FAILED: secondary operation request while a slew runs");
  assert property (slew_amount_in_range)
  else $error("ASSERTION FAILED: secondary slew amount outside +-2^31 ns");

endmodule

bind wtb_secondary_timer wtb_secondary_timer_chk u_secondary_timer_chk (
    .clk_ref      (clk),
    .rst_n        (rst_n),
    .n_q          (n_q),
    .valid2_q     (valid2_q),
    .time2_q      (time2_q),
    .next_valid   (bundle_next.valid),
    .next_sec_time(bundle_next.sec_time),
    .next_sec_next(bundle_next.sec_next),
    .next_op_apply(bundle_next.op_apply),
    .next_op_ack  (bundle_next.op_ack),
    .slew_run_q   (slew_run_q),
    .op_request   (op_request),
    .sys_in_reset (snap_in.sys_in_reset),
    .op           (op),
    .step_take    (step_take),
    .corr_take    (corr_take),
    .corr_adjust  (corr_adjust),
    .tick_low     (count_q[TICK_CNT_W-1:0]),
    .base_load    (base_load),
    .follow_now   (follow_now),
    .reseed_now   (reseed_now),
    .reseed_due_q (reseed_due_q),
    .snap         (snap_in.snap),
    .valid1_q     (valid1_q),
    .valid1_out_q (valid1_out_q),
    .sec_valid    (sec_valid)
);

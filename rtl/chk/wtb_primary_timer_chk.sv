// Assertions of the primary timer
module wtb_primary_timer_chk
  import wtb_pkg::*;
(
    input logic         clk_sys,
    input logic         rst_n,
    input logic         tick,
    input logic         op_apply,
    input logic         tick_op_apply,
    input logic         step_start,
    input op_t          op,
    input logic         reload_req,
    input logic         load_now,
    input time_t        time_out,
    input logic         time_valid,
    input logic         slew_busy,
    input logic         slew_done,
    input logic         reload_done,
    input logic  [31:0] rem_hi_q,
    input logic         rem_borrow_q,
    input logic  [31:0] step_c_q,
    input logic         step_q2
);

  localparam time_t HALF_RANGE = time_t'(1) << (TIME_W - 1);
  localparam logic signed [63:0] SLEW_LIMIT = 64'sd2147483648;

  // Inputs
  property reload_req_on_tick;
    @(posedge clk_sys) disable iff (!rst_n) reload_req |-> tick;
  endproperty

  property slew_amount_in_range;
    @(posedge clk_sys) disable iff (!rst_n) tick && op_apply && (op.kind == OP_SLEW) |->
        (op.amount <= SLEW_LIMIT) && (op.amount >= -SLEW_LIMIT);
  endproperty

  // The register unit completes an operation only at an observed tick
  property op_apply_on_tick;
    @(posedge clk_sys) disable iff (!rst_n) op_apply |-> tick;
  endproperty

  // A late step (tick A skipped) on a tick that loads is already in the loaded secondary time
  property late_step_not_with_load;
    @(posedge clk_sys) disable iff (!rst_n) op_apply && !tick_op_apply && load_now |-> !step_start;
  endproperty

  assert property (reload_req_on_tick)
  else $error("ASSERTION FAILED: primary reload request outside a tick");
  assert property (op_apply_on_tick)
  else $error("ASSERTION FAILED: primary op_apply outside a tick");
  assert property (late_step_not_with_load)
  else $error("ASSERTION FAILED: primary added a late step on a tick that loads");
  assert property (slew_amount_in_range)
  else $error("ASSERTION FAILED: primary slew amount outside +-2^31 ns");

  // The time only goes backward when a load lands (modulo 2^96). A step of 2^63 ns or
  // more looks like a decrease in modulo arithmetic, so the cycle a step lands is left out.
  localparam int unsigned STEP_TO_OUTPUT = 3;

  property time_never_decreases;
    @(posedge clk_sys) disable iff (!rst_n) $past(
        rst_n
    ) && !reload_done && !$past(
        step_q2, STEP_TO_OUTPUT
    ) |-> (time_out - $past(
        time_out
    )) < HALF_RANGE;
  endproperty

  assert property (time_never_decreases)
  else $error("ASSERTION FAILED: primary time decreased without a load");

  // A load drops time_valid for three cycles and lands in the fourth
  property load_sequence;
    @(posedge clk_sys) disable iff (!rst_n) load_now |=> !time_valid [* 3] ##1 (time_valid &&
        reload_done);
  endproperty

  assert property (load_sequence)
  else $error("ASSERTION FAILED: primary load did not land four cycles after its tick");

  // Slew handshake
  property done_ends_busy;
    @(posedge clk_sys) disable iff (!rst_n) slew_done |-> $past(
        slew_busy
    ) && !slew_busy;
  endproperty

  property busy_ends_with_done;
    @(posedge clk_sys) disable iff (!rst_n) $past(
        rst_n
    ) && $fell(
        slew_busy
    ) |-> slew_done;
  endproperty

  assert property (done_ends_busy)
  else $error("ASSERTION FAILED: primary slew_done without a running slew");
  assert property (busy_ends_with_done)
  else $error("ASSERTION FAILED: primary slew ended without slew_done");

  // Remainder and step ranges
  property remainder_not_negative;
    @(posedge clk_sys) disable iff (!rst_n) slew_busy |-> !((rem_hi_q == '0) && rem_borrow_q);
  endproperty

  property step_below_half_ns;
    @(posedge clk_sys) disable iff (!rst_n) !step_c_q[31];
  endproperty

  assert property (remainder_not_negative)
  else $error("ASSERTION FAILED: primary slew remainder below zero");
  assert property (step_below_half_ns)
  else $error("ASSERTION FAILED: primary slew step not below 2^31");

endmodule

bind wtb_primary_timer wtb_primary_timer_chk u_primary_timer_chk (
    .clk_sys     (clk_sys),
    .rst_n       (rst_n),
    .tick        (ticks.tick),
    .op_apply    (op_apply),
    .tick_op_apply(ticks.bundle.op_apply),
    .step_start  (step_start),
    .op          (op),
    .reload_req  (reload_req),
    .load_now    (load_now),
    .time_out    (time_out),
    .time_valid  (time_valid),
    .slew_busy   (slew_busy),
    .slew_done   (slew_done),
    .reload_done (reload_done),
    .rem_hi_q    (rem_hi_q),
    .rem_borrow_q(rem_borrow_q),
    .step_c_q    (step_c_q),
    .step_q2     (step_q2)
);

// Timebase operation requests of the register unit (step, slew)
module wtb_op_ctrl
  import wtb_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    // OP_AMOUNT writes, bytes already merged by the strobe mask
    input  logic               amount_lo_we,
    input  logic               amount_hi_we,
    input  logic        [31:0] wdata,
    input  logic        [31:0] strb_mask,
    // OP_CTRL write that passed the access checks
    input  logic               request,
    input  op_kind_e           request_kind,
    // observed ticks and the primary
    input  logic               tick,
    input  logic               tick_op_ack,
    input  logic               ref_in_reset,
    input  logic               slew_done,
    // register view
    output logic signed [63:0] amount,
    output logic               busy,
    output logic               refused,
    output logic               applied,
    output logic               aborted,
    output op_kind_e           last_kind,
    output logic               request_err,
    output logic               step_refused,
    // the operation completes in clk_sys (primary timer and freshness monitors)
    output logic               apply,
    // crossing
    output op_t                op,
    output logic               op_tgl
);

  // Slew amounts are limited to +-2^31 ns
  localparam logic signed [63:0] SLEW_AMOUNT_MAX = 64'sd2147483648;
  localparam logic signed [63:0] SLEW_AMOUNT_MIN = -64'sd2147483648;
  // Cycles after the clk_sys reset before a bundle is trusted to show the toggle of the reset
  localparam int unsigned ARM_CYCLES = 40;
  localparam int unsigned ARM_W = $clog2(ARM_CYCLES + 1);

  logic signed [63:0] amount_q;
  logic               slew_in_range_q;
  op_t                op_q;
  logic               busy_q;
  logic               refused_q;
  logic               applied_q;
  logic               aborted_q;
  logic               sent_q;
  logic               slewing_q;
  logic               consumed_q;
  logic               tgl_q;
  logic               value_err;
  logic               no_op;
  logic               accept;
  logic               refuse;
  logic               apply_seen;
  logic               sent_next;
  logic               consumed_next;
  logic               armed_q;
  logic               arm_set;
  logic               armed_next;
  logic [  ARM_W-1:0] arm_age_q;

  // Amount, checked one cycle after each write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      amount_q        <= '0;
      slew_in_range_q <= 1'b1;
    end else begin
      if (amount_lo_we) begin
        amount_q[31:0] <= (amount_q[31:0] & ~strb_mask) | (wdata & strb_mask);
      end
      if (amount_hi_we) begin
        amount_q[63:32] <= (amount_q[63:32] & ~strb_mask) | (wdata & strb_mask);
      end
      slew_in_range_q <= amount_q >= SLEW_AMOUNT_MIN && amount_q <= SLEW_AMOUNT_MAX;
    end
  end

  always_comb begin
    case (request_kind)
      OP_STEP: value_err = amount_q < 0;
      OP_SLEW: value_err = !slew_in_range_q;
      default: value_err = 1'b1;
    endcase
  end

  // Kind 0 is a write that does nothing. An operation cannot cross while clk_ref is in reset,
  // so it is refused there. Refusals come before the busy check.
  assign no_op = request_kind == OP_NONE;
  assign request_err = !no_op && (busy_q || value_err || ref_in_reset);
  assign accept = request && !no_op && !request_err;
  assign refuse = request && !no_op && (value_err || ref_in_reset);

  // Completion. clk_ref takes an operation in the bundle that carries op_apply (apply tick A),
  // and from that bundle on op_ack, the toggle it has taken, equals ours. clk_sys may skip tick A
  // (stopped or in reset over its edge) and observe only a later tick, so we complete at the
  // first observed tick whose op_ack equals the toggle we sent. Until clk_ref has taken the
  // operation every bundle shows the toggle before it, which differs from ours.
  //
  // After the clk_sys reset our toggle is 0, but bundles written before clk_ref saw the reset
  // drop the toggle may still show 1, and a bundle can be observed up to a tick after its edge.
  // So the toggle of an operation accepted after the reset is flipped (sent) only once we are
  // armed: ARM_CYCLES after the reset, an observed bundle shows our toggle. The cycles outlast the
  // bundles written before clk_ref saw the drop, also when clk_sys stood still in the reset, and
  // the compare skips the bundles that clk_ref writes after a stall before it has seen the drop.
  // Until then the operation is held and clk_ref sees nothing.
  assign arm_set = !armed_q && tick && (arm_age_q == ARM_W'(ARM_CYCLES)) && (tick_op_ack == tgl_q);
  assign armed_next = armed_q || arm_set;
  assign apply_seen = tick && sent_q && armed_q && (tick_op_ack == tgl_q);
  assign apply = apply_seen && !ref_in_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q   <= 1'b0;
      arm_age_q <= '0;
    end else begin
      armed_q <= armed_next;
      if (arm_age_q != ARM_W'(ARM_CYCLES)) begin
        arm_age_q <= arm_age_q + 1'b1;
      end
    end
  end

  // The toggle is consumed parity XOR sent, as for commits
  always_comb begin
    sent_next     = sent_q;
    consumed_next = consumed_q;
    if (ref_in_reset) begin
      consumed_next = 1'b0;
      sent_next     = 1'b0;
    end else if (accept) begin
      sent_next = 1'b1;
    end else if (apply) begin
      sent_next     = 1'b0;
      consumed_next = tgl_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_q       <= '{kind: OP_NONE, amount: '0};
      sent_q     <= 1'b0;
      consumed_q <= 1'b0;
      tgl_q      <= 1'b0;
      busy_q     <= 1'b0;
      slewing_q  <= 1'b0;
      refused_q  <= 1'b0;
      applied_q  <= 1'b0;
      aborted_q  <= 1'b0;
    end else begin
      sent_q     <= sent_next;
      consumed_q <= consumed_next;
      tgl_q      <= consumed_next ^ (sent_next && armed_next);

      if (accept) begin
        op_q      <= '{kind: request_kind, amount: amount_q};
        busy_q    <= 1'b1;
        refused_q <= 1'b0;
        applied_q <= 1'b0;
        aborted_q <= 1'b0;
      end else if (refuse) begin
        refused_q <= 1'b1;
      end

      if (ref_in_reset && sent_q) begin
        busy_q    <= 1'b0;
        aborted_q <= 1'b1;
      end else if (apply) begin
        applied_q <= 1'b1;
        if (op_q.kind == OP_SLEW) begin
          slewing_q <= 1'b1;
        end else begin
          busy_q <= 1'b0;
        end
      end else if (slewing_q && slew_done) begin
        slewing_q <= 1'b0;
        busy_q    <= 1'b0;
      end
    end
  end

  assign amount = amount_q;
  assign busy = busy_q;
  assign refused = refused_q;
  assign applied = applied_q;
  assign aborted = aborted_q;
  assign last_kind = op_q.kind;
  assign step_refused = refuse && request_kind == OP_STEP;
  assign op = op_q;
  assign op_tgl = tgl_q;

endmodule

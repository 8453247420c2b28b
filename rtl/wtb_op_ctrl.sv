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
    input  logic               tick_op_apply,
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
    // crossing
    output op_t                op,
    output logic               op_tgl
);

  // Slew amounts are limited to +-2^31 ns
  localparam logic signed [63:0] SLEW_AMOUNT_MAX = 64'sd2147483648;
  localparam logic signed [63:0] SLEW_AMOUNT_MIN = -64'sd2147483648;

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
  assign apply_seen = tick && tick_op_apply && sent_q;

  // The toggle is consumed parity XOR sent, as for commits
  always_comb begin
    sent_next     = sent_q;
    consumed_next = consumed_q;
    if (ref_in_reset) begin
      consumed_next = 1'b0;
      sent_next     = 1'b0;
    end else if (accept) begin
      sent_next = 1'b1;
    end else if (apply_seen) begin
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
      tgl_q      <= consumed_next ^ sent_next;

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
      end else if (apply_seen) begin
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

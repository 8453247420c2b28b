// Slew step (increment times slew rate, shifted down by 20) by a serial multiplier
module wtb_slew_step
  import wtb_pkg::*;
#(
    localparam int unsigned STEP_W = 32
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  inc_t                   inc,
    input  logic [SLEW_RATE_W-1:0] rate,
    output logic [     STEP_W-1:0] step
);

  // The product is built MSB first, two cycles per rate bit (low segment with a
  // registered carry, then the high segment), and the pass repeats forever, so a new
  // increment or rate is in use at most two passes (46 cycles) after it changes.
  localparam int unsigned PROD_W = INC_W + SLEW_RATE_W;
  localparam int unsigned HI_W = PROD_W - SEG_W;
  localparam int unsigned BIT_W = $clog2(SLEW_RATE_W);

  logic [      SEG_W-1:0] acc_lo_q;
  logic [       HI_W-1:0] acc_hi_q;
  logic                   carry_q;
  logic                   phase_q;
  logic [      BIT_W-1:0] bit_q;
  inc_t                   inc_q;
  logic [SLEW_RATE_W-1:0] rate_q;
  inc_t                   addend_q;
  logic [        SEG_W:0] lo_sum;
  logic [       HI_W-1:0] hi_sum;
  logic [       HI_W-1:0] hi_shifted;

  // The rate shifts up one bit per pass step, so its top bit picks the addend of the
  // next step, which is registered ahead of the adders
  assign lo_sum = {1'b0, acc_lo_q[SEG_W-2:0], 1'b0} + (SEG_W + 1)'(addend_q[SEG_W-1:0]);
  assign hi_sum = acc_hi_q + HI_W'(addend_q[INC_W-1:SEG_W]) + HI_W'(carry_q);
  assign hi_shifted = {acc_hi_q[HI_W-2:0], acc_lo_q[SEG_W-1]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_lo_q <= '0;
      acc_hi_q <= '0;
      carry_q  <= 1'b0;
      phase_q  <= 1'b0;
      bit_q    <= BIT_W'(SLEW_RATE_W - 1);
      inc_q    <= '0;
      rate_q   <= '0;
      addend_q <= '0;
      step     <= '0;
    end else if (!phase_q) begin
      acc_lo_q <= lo_sum[SEG_W-1:0];
      carry_q  <= lo_sum[SEG_W];
      acc_hi_q <= hi_shifted;
      phase_q  <= 1'b1;
    end else begin
      acc_hi_q <= hi_sum;
      phase_q  <= 1'b0;
      if (bit_q == '0) begin
        acc_lo_q <= '0;
        acc_hi_q <= '0;
        bit_q    <= BIT_W'(SLEW_RATE_W - 1);
        inc_q    <= inc;
        rate_q   <= rate;
        addend_q <= rate[SLEW_RATE_W-1] ? inc : '0;
        step     <= STEP_W'({hi_sum, acc_lo_q} >> SLEW_RATE_SHIFT);
      end else begin
        bit_q    <= bit_q - 1'b1;
        rate_q   <= {rate_q[SLEW_RATE_W-2:0], 1'b0};
        addend_q <= rate_q[SLEW_RATE_W-2] ? inc_q : '0;
      end
    end
  end

endmodule

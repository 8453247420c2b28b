// Secondary interpolator in clk_sys. On every observed tick with a valid bundle it loads
// secondary(k) plus the latency and then adds the primary increment each cycle, but it
// never passes secondary(k+1) plus the latency: we count the distance left to that clamp
// and stop at zero, so with clk_sys fast it holds and with clk_sys slow the next load
// steps it forward. The base of the next tick (its secondary value plus the latency) is
// summed during the current tick, so a load takes effect in the cycle after the tick.
module wtb_interp
  import wtb_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               tick,
    input  logic               sec_valid,
    input  time_t              sec_time,
    input  time_t              sec_next,
    input  logic               hold_corr_valid,
    input  logic signed [31:0] hold_corr,
    input  inc_t               inc,
    input  logic        [31:0] latency,
    output time_t              value,
    output logic               loaded,
    output logic               full_step,
    output logic               corr_apply,
    output logic               corr_next,
    output logic signed [31:0] corr
);

  localparam int unsigned SPAN_W = INC_W;
  localparam int unsigned HIGH_W = TIME_W - SPAN_W;
  localparam int unsigned CORR_W = 32;
  localparam int unsigned LAT_SHIFT = FRAC_W - OFFSET_FRAC_W;

  typedef logic [SPAN_W-1:0] span_t;
  typedef logic [SEG_W-1:0] seg_t;

  // Next base, secondary(k+1) plus the latency, in segments over three cycles and its
  // high part plus one in a fourth
  logic  [2*SEG_W-1:0] latency_wide;
  logic  [    SEG_W:0] next0_sum;
  logic  [    SEG_W:0] next1_sum;
  seg_t                next0_q;
  seg_t                next1_q;
  seg_t                next2_q;
  logic                next_carry0_q;
  logic                next_carry1_q;
  seg_t                pending1_q;
  seg_t                pending2_q;
  logic  [        3:0] next_stage_q;
  time_t               next_sec_q;
  logic                next_sec_valid_q;
  time_t               next_base;
  logic  [ HIGH_W-1:0] next_high_plus_q;
  logic                next_ready;

  assign latency_wide = (2 * SEG_W)'(latency) << LAT_SHIFT;
  assign next0_sum = {1'b0, sec_next[SEG_W-1:0]} + {1'b0, latency_wide[SEG_W-1:0]};
  assign next1_sum = {1'b0, pending1_q} + {1'b0, latency_wide[2*SEG_W-1:SEG_W]} +
      (SEG_W + 1)'(next_carry0_q);
  assign next_base = {next2_q, next1_q, next0_q};
  assign next_ready = next_stage_q[3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next0_q          <= '0;
      next1_q          <= '0;
      next2_q          <= '0;
      next_carry0_q    <= 1'b0;
      next_carry1_q    <= 1'b0;
      pending1_q       <= '0;
      pending2_q       <= '0;
      next_stage_q     <= '0;
      next_sec_q       <= '0;
      next_sec_valid_q <= 1'b0;
      next_high_plus_q <= '0;
    end else if (tick) begin
      next0_q          <= next0_sum[SEG_W-1:0];
      next_carry0_q    <= next0_sum[SEG_W];
      pending1_q       <= sec_next[2*SEG_W-1:SEG_W];
      pending2_q       <= sec_next[3*SEG_W-1:2*SEG_W];
      next_stage_q     <= 4'b0001;
      next_sec_q       <= sec_next;
      next_sec_valid_q <= sec_valid;
    end else begin
      next_stage_q <= {next_stage_q[2:0], 1'b0} | {next_stage_q[3], 3'b000};
      if (next_stage_q[0]) begin
        next1_q       <= next1_sum[SEG_W-1:0];
        next_carry1_q <= next1_sum[SEG_W];
      end
      if (next_stage_q[1]) begin
        next2_q <= pending2_q + SEG_W'(next_carry1_q);
      end
      if (next_stage_q[2]) begin
        next_high_plus_q <= next_base[TIME_W-1:SPAN_W] + 1'b1;
      end
    end
  end

  // A tick loads only if its value is the one summed during the previous tick. Any other
  // tick (the first one, one after a skipped count or after a reseed) is not loaded, and
  // the interpolator stays at its clamp until the next tick, which will match.
  logic load;

  assign load = tick && sec_valid && next_ready && next_sec_valid_q && (sec_time == next_sec_q);

  // Holdover correction in 2^-32 ns, modulo 2^40 like the distance it is taken from. The
  // clamp of the tick that brings it stays on the uncorrected value, and the output
  // offset takes the correction up at the next load.
  span_t corr_span;

  assign corr_span = {hold_corr[SPAN_W-LAT_SHIFT-1:0], {LAT_SHIFT{1'b0}}};

  // Distance to the clamp. It is taken modulo 2^40, which only shortens it after a
  // large step, so the clamp can only come early, never late.
  logic        [  SPAN_W:0] span_first;
  span_t                    span_now;
  logic        [  SPAN_W:0] remain_step;
  span_t                    base_low_q;
  logic        [HIGH_W-1:0] base_high_q;
  logic        [HIGH_W-1:0] base_high_plus_q;
  span_t                    remain_q;
  span_t                    delta_q;
  span_t                    span_q;
  logic                     loaded_q;
  logic                     full_q;
  logic                     corr_pending_q;
  logic signed [CORR_W-1:0] corr_pending_value_q;
  logic                     corr_apply_q;
  logic signed [CORR_W-1:0] corr_q;

  assign span_now = sec_next[SPAN_W-1:0] - sec_time[SPAN_W-1:0] -
      (hold_corr_valid ? corr_span : '0);
  assign span_first = {1'b0, span_now} - {1'b0, inc};
  assign remain_step = {1'b0, remain_q} - {1'b0, inc};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_low_q           <= '0;
      base_high_q          <= '0;
      base_high_plus_q     <= '0;
      remain_q             <= '0;
      delta_q              <= '0;
      span_q               <= '0;
      loaded_q             <= 1'b0;
      full_q               <= 1'b0;
      corr_pending_q       <= 1'b0;
      corr_pending_value_q <= '0;
      corr_apply_q         <= 1'b0;
      corr_q               <= '0;
    end else if (load) begin
      base_low_q           <= next_base[SPAN_W-1:0];
      base_high_q          <= next_base[TIME_W-1:SPAN_W];
      base_high_plus_q     <= next_high_plus_q;
      remain_q             <= span_first[SPAN_W] ? '0 : span_first[SPAN_W-1:0];
      delta_q              <= span_first[SPAN_W] ? span_now : inc;
      span_q               <= span_now;
      loaded_q             <= 1'b1;
      full_q               <= !span_first[SPAN_W];
      corr_apply_q         <= corr_pending_q;
      corr_q               <= corr_pending_value_q;
      corr_pending_q       <= hold_corr_valid;
      corr_pending_value_q <= hold_corr;
    end else begin
      corr_apply_q <= 1'b0;
      if (tick && sec_valid) begin
        corr_pending_q       <= hold_corr_valid;
        corr_pending_value_q <= hold_corr;
      end
      if (!remain_step[SPAN_W]) begin
        remain_q <= remain_step[SPAN_W-1:0];
        delta_q  <= delta_q + inc;
        full_q   <= loaded_q;
      end else begin
        remain_q <= '0;
        delta_q  <= span_q;
        full_q   <= 1'b0;
      end
    end
  end

  // Value: the low 40 bits add the distance, the high part takes the precomputed carry
  logic [SPAN_W:0] low_sum;

  assign low_sum    = {1'b0, base_low_q} + {1'b0, delta_q};
  assign value      = {low_sum[SPAN_W] ? base_high_plus_q : base_high_q, low_sum[SPAN_W-1:0]};

  assign loaded     = loaded_q;
  assign full_step  = full_q;
  assign corr_apply = corr_apply_q;
  assign corr_next  = load && corr_pending_q;
  assign corr       = corr_q;

endmodule

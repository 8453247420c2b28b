// Output of the failover multiplexer: selected source plus the output offset, with the
// monotonic guard. The offset is a signed 64-bit value in 2^-32 ns kept as two 32-bit
// segments, the high one a cycle behind, so each step is one 32-bit add. At a switch it
// takes up old source minus new source (precomputed in a three-stage difference
// pipeline), and otherwise it decays by at most one slew step toward zero, only in
// cycles in which the selected source advanced by a full increment.
module wtb_out_stage
  import wtb_pkg::*;
#(
    localparam int unsigned STEP_W = 32,
    localparam int unsigned STATUS_IN_W = 4
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  time_t                         pri_time_in,
    input  time_t                         int_time_in,
    input  logic                          int_full_in,
    input  logic                          int_corr_apply_in,
    input  logic signed [           31:0] int_corr_in,
    input  logic        [            1:0] select_in,
    input  logic                          switch_to_secondary_in,
    input  logic                          switch_to_primary_in,
    input  logic                          clear_offset_in,
    input  logic                          source_valid_in,
    input  logic        [STATUS_IN_W-1:0] status_in,
    input  inc_t                          inc,
    input  logic        [     STEP_W-1:0] step,
    output time_t                         out_time,
    output logic                          out_valid,
    output tb_status_t                    out_status,
    output logic                          monotonic_fault
);

  localparam int unsigned SEL_SECONDARY = 1;
  localparam int unsigned DIFF_DELAY = 3;
  localparam int unsigned OUT_DELAY = 7;
  localparam int unsigned QUIET_CYCLES = 3;
  localparam int unsigned QUIET_W = 2;
  localparam int unsigned STEP3_W = STEP_W + 2;
  localparam int unsigned FAULT_STRETCH = 32;
  localparam int unsigned STRETCH_W = $clog2(FAULT_STRETCH + 1);
  localparam int unsigned ADV_W = INC_W;
  localparam int unsigned ADV_MID_W = ADV_W - SEG_W;
  localparam int unsigned ADV_HIGH_W = ADV_MID_W + 1;
  localparam logic [2*SEG_W-1:0] GAP_MAX = {2'b00, {(2 * SEG_W - 2) {1'b1}}};
  localparam logic [2*SEG_W-1:0] GAP_MIN = {2'b11, {(2 * SEG_W - 2) {1'b0}}};

  typedef logic [SEG_W-1:0] seg_t;

  function automatic seg_t segment(time_t value, int unsigned index);
    return value[index*SEG_W+:SEG_W];
  endfunction

  // Input register, so both sources enter the adders from flops
  time_t                         pri_time;
  time_t                         int_time;
  logic                          int_full;
  logic                          int_corr_apply;
  logic signed [           31:0] int_corr;
  logic        [            1:0] select;
  logic                          switch_to_secondary;
  logic                          switch_to_primary;
  logic                          clear_offset;
  logic                          source_valid;
  logic        [STATUS_IN_W-1:0] status;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pri_time            <= '0;
      int_time            <= '0;
      int_full            <= 1'b0;
      int_corr_apply      <= 1'b0;
      int_corr            <= '0;
      select              <= 2'b01;
      switch_to_secondary <= 1'b0;
      switch_to_primary   <= 1'b0;
      clear_offset        <= 1'b0;
      source_valid        <= 1'b0;
      status              <= '0;
    end else begin
      pri_time            <= pri_time_in;
      int_time            <= int_time_in;
      int_full            <= int_full_in;
      int_corr_apply      <= int_corr_apply_in;
      int_corr            <= int_corr_in;
      select              <= select_in;
      switch_to_secondary <= switch_to_secondary_in;
      switch_to_primary   <= switch_to_primary_in;
      clear_offset        <= clear_offset_in;
      source_valid        <= source_valid_in;
      status              <= status_in;
    end
  end

  // Source of each cycle
  time_t source;
  logic  on_secondary;

  assign on_secondary = select[SEL_SECONDARY];
  assign source = on_secondary ? int_time : pri_time;

  // Both differences, old source minus new source, in three skewed segments
  logic [SEG_W:0] pi0;
  logic [SEG_W:0] ip0;
  logic [SEG_W:0] pi1;
  logic [SEG_W:0] ip1;
  seg_t           pi2;
  seg_t           ip2;
  seg_t           pi0_q        [3];
  seg_t           ip0_q        [3];
  logic           pi_borrow0_q;
  logic           ip_borrow0_q;
  seg_t           pi1_q        [2];
  seg_t           ip1_q        [2];
  logic           pi_borrow1_q;
  logic           ip_borrow1_q;
  seg_t           pi2_q;
  seg_t           ip2_q;
  seg_t           pri1_q;
  seg_t           int1_q;
  seg_t           pri2_q       [2];
  seg_t           int2_q       [2];

  assign pi0 = {1'b0, segment(pri_time, 0)} - {1'b0, segment(int_time, 0)};
  assign ip0 = {1'b0, segment(int_time, 0)} - {1'b0, segment(pri_time, 0)};
  assign pi1 = {1'b0, pri1_q} - {1'b0, int1_q} - (SEG_W + 1)'(pi_borrow0_q);
  assign ip1 = {1'b0, int1_q} - {1'b0, pri1_q} - (SEG_W + 1)'(ip_borrow0_q);
  assign pi2 = pri2_q[1] - int2_q[1] - SEG_W'(pi_borrow1_q);
  assign ip2 = int2_q[1] - pri2_q[1] - SEG_W'(ip_borrow1_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pi0_q        <= '{default: '0};
      ip0_q        <= '{default: '0};
      pi_borrow0_q <= 1'b0;
      ip_borrow0_q <= 1'b0;
      pi1_q        <= '{default: '0};
      ip1_q        <= '{default: '0};
      pi_borrow1_q <= 1'b0;
      ip_borrow1_q <= 1'b0;
      pi2_q        <= '0;
      ip2_q        <= '0;
      pri1_q       <= '0;
      int1_q       <= '0;
      pri2_q       <= '{default: '0};
      int2_q       <= '{default: '0};
    end else begin
      pi0_q[0]     <= pi0[SEG_W-1:0];
      ip0_q[0]     <= ip0[SEG_W-1:0];
      pi0_q[1]     <= pi0_q[0];
      ip0_q[1]     <= ip0_q[0];
      pi0_q[2]     <= pi0_q[1];
      ip0_q[2]     <= ip0_q[1];
      pi_borrow0_q <= pi0[SEG_W];
      ip_borrow0_q <= ip0[SEG_W];
      pri1_q       <= segment(pri_time, 1);
      int1_q       <= segment(int_time, 1);
      pri2_q[0]    <= segment(pri_time, 2);
      int2_q[0]    <= segment(int_time, 2);
      pri2_q[1]    <= pri2_q[0];
      int2_q[1]    <= int2_q[0];
      pi1_q[0]     <= pi1[SEG_W-1:0];
      ip1_q[0]     <= ip1[SEG_W-1:0];
      pi1_q[1]     <= pi1_q[0];
      ip1_q[1]     <= ip1_q[0];
      pi_borrow1_q <= pi1[SEG_W];
      ip_borrow1_q <= ip1[SEG_W];
      pi2_q        <= pi2;
      ip2_q        <= ip2;
    end
  end

  // A gap beyond 2^30 ns is clipped, and the output then steps by the rest
  logic [2*SEG_W-1:0] gap_pi;
  logic [2*SEG_W-1:0] gap_ip;

  always_comb begin
    if ((pi2_q == {SEG_W{pi1_q[1][SEG_W-1]}}) && (pi1_q[1][SEG_W-1] == pi1_q[1][SEG_W-2])) begin
      gap_pi = {pi1_q[1], pi0_q[2]};
    end else begin
      gap_pi = pi2_q[SEG_W-1] ? GAP_MIN : GAP_MAX;
    end
    if ((ip2_q == {SEG_W{ip1_q[1][SEG_W-1]}}) && (ip1_q[1][SEG_W-1] == ip1_q[1][SEG_W-2])) begin
      gap_ip = {ip1_q[1], ip0_q[2]};
    end else begin
      gap_ip = ip2_q[SEG_W-1] ? GAP_MIN : GAP_MAX;
    end
  end

  // Full advance of the primary, from the low 40 bits. The difference and the compare
  // each take a 32-bit add whose carry picks one of two upper results formed beside it.
  logic [     ADV_W-1:0] pri_prev_q;
  logic [     ADV_W-1:0] pri_advance_q;
  logic                  pri_full_q          [2];
  logic [       SEG_W:0] advance_low;
  logic [ ADV_MID_W-1:0] advance_high;
  logic [ ADV_MID_W-1:0] advance_high_borrow;
  logic [       SEG_W:0] short_low;
  logic [ADV_HIGH_W-1:0] short_high;
  logic [ADV_HIGH_W-1:0] short_high_borrow;
  logic [     ADV_W-1:0] advance;
  logic                  advance_short;

  assign advance_low = {1'b0, pri_time[SEG_W-1:0]} - {1'b0, pri_prev_q[SEG_W-1:0]};
  assign advance_high = pri_time[ADV_W-1:SEG_W] - pri_prev_q[ADV_W-1:SEG_W];
  assign advance_high_borrow = advance_high - 1'b1;
  assign advance = {
    advance_low[SEG_W] ? advance_high_borrow : advance_high, advance_low[SEG_W-1:0]
  };

  assign short_low = {1'b0, pri_advance_q[SEG_W-1:0]} - {1'b0, inc[SEG_W-1:0]};
  assign short_high = ADV_HIGH_W'(pri_advance_q[ADV_W-1:SEG_W]) - ADV_HIGH_W'(inc[ADV_W-1:SEG_W]);
  assign short_high_borrow = short_high - 1'b1;
  assign advance_short = short_low[SEG_W] ? short_high_borrow[ADV_HIGH_W-1] :
      short_high[ADV_HIGH_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pri_prev_q    <= '0;
      pri_advance_q <= '0;
      pri_full_q    <= '{default: 1'b0};
    end else begin
      pri_prev_q    <= pri_time[ADV_W-1:0];
      pri_advance_q <= advance;
      pri_full_q[0] <= !advance_short;
      pri_full_q[1] <= pri_full_q[0];
    end
  end

  // Controls delayed to the offset step
  typedef struct packed {
    logic on_secondary;
    logic to_secondary;
    logic to_primary;
    logic clear;
    logic int_full;
    logic corr_apply;
    logic signed [31:0] corr;
  } control_t;

  control_t control_in;
  control_t control_q  [DIFF_DELAY];
  control_t control;

  always_comb begin
    control_in.on_secondary = on_secondary;
    control_in.to_secondary = switch_to_secondary;
    control_in.to_primary   = switch_to_primary;
    control_in.clear        = clear_offset;
    control_in.int_full     = int_full;
    control_in.corr_apply   = int_corr_apply;
    control_in.corr         = int_corr;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      control_q <= '{default: '0};
    end else begin
      control_q[0] <= control_in;
      for (int unsigned i = 1; i < DIFF_DELAY; i++) begin
        control_q[i] <= control_q[i-1];
      end
    end
  end

  assign control = control_q[DIFF_DELAY-1];

  // Offset step
  seg_t               low_q;
  seg_t               low_d_q;
  seg_t               high_q;
  seg_t               high_add_q;
  logic               high_carry_q;
  logic               high_zero_q;
  logic               big_q;
  logic [QUIET_W-1:0] quiet_q;
  logic [STEP3_W-1:0] step3_q;
  logic [ STEP_W-1:0] step_q;
  logic [ STEP_W-1:0] step_negated_q;
  logic               step_new_q;
  seg_t               high_prev;
  logic               negative;
  logic               full;
  logic               event_now;
  logic               corr_now;
  logic               decay;
  seg_t               add_operand;
  logic               add_carry_in;
  seg_t               high_operand;
  logic [    SEG_W:0] low_sum;
  logic               decay_to_zero;
  logic [2*SEG_W-1:0] corr_wide;
  logic [STEP3_W-1:0] big_sum;
  logic               big_next;

  assign corr_wide = {{(SEG_W - 16) {control.corr[31]}}, control.corr, 16'b0};
  assign high_prev = high_zero_q ? '0 : high_q + high_add_q + SEG_W'(high_carry_q);
  assign negative = high_q[SEG_W-1];
  assign full = control.on_secondary ? control.int_full : pri_full_q[1];
  assign corr_now = control.corr_apply && control.on_secondary && !control.to_secondary;
  assign event_now = control.clear || control.to_secondary || control.to_primary || corr_now ||
      step_new_q;
  assign decay = !event_now && full && (quiet_q == QUIET_W'(QUIET_CYCLES));

  always_comb begin
    add_operand  = '0;
    add_carry_in = 1'b0;
    high_operand = '0;
    if (control.to_secondary) begin
      add_operand  = gap_pi[SEG_W-1:0];
      high_operand = gap_pi[2*SEG_W-1:SEG_W];
    end else if (control.to_primary) begin
      add_operand  = gap_ip[SEG_W-1:0];
      high_operand = gap_ip[2*SEG_W-1:SEG_W];
    end else if (corr_now) begin
      add_operand  = ~corr_wide[SEG_W-1:0];
      add_carry_in = 1'b1;
      high_operand = ~corr_wide[2*SEG_W-1:SEG_W];
    end else if (decay && !negative) begin
      add_operand  = ~step_q;
      add_carry_in = 1'b1;
      high_operand = '1;
    end else if (decay) begin
      add_operand = step_q;
    end
  end

  assign low_sum = {1'b0, low_q} + {1'b0, add_operand} + (SEG_W + 1)'(add_carry_in);

  // Near zero the last step takes the exact remainder. The magnitude test looks three
  // cycles back with three steps of margin, so it never needs the high segment of the
  // current cycle. After any other change, a new slew step included, the decay waits
  // until the test has settled. A negative offset ends at zero when the sum passes 2^32,
  // which we tell from the carry and a compare beside the adder.
  always_comb begin
    decay_to_zero = 1'b0;
    if (decay && !big_q) begin
      if (!negative) begin
        decay_to_zero = !low_sum[SEG_W];
      end else begin
        decay_to_zero = (low_q == '0) || (low_sum[SEG_W] && (low_q != step_negated_q));
      end
    end
  end

  assign big_sum = STEP3_W'(low_d_q) + step3_q;
  always_comb begin
    if (!negative) begin
      big_next = (high_q != '0) || ((STEP3_W'(low_d_q) >= step3_q) && (low_d_q != '0));
    end else begin
      big_next = (high_q != '1) || (low_d_q == '0) || (big_sum <= STEP3_W'(64'h1_0000_0000));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_q          <= '0;
      low_d_q        <= '0;
      high_q         <= '0;
      high_add_q     <= '0;
      high_carry_q   <= 1'b0;
      high_zero_q    <= 1'b0;
      big_q          <= 1'b0;
      quiet_q        <= '0;
      step3_q        <= '0;
      step_q         <= '0;
      step_negated_q <= '0;
      step_new_q     <= 1'b0;
    end else begin
      step_q         <= step;
      step_negated_q <= -step;
      step_new_q     <= step != step_q;
      step3_q        <= STEP3_W'(step_q) + STEP3_W'({step_q, 1'b0});
      low_d_q        <= low_q;
      high_q         <= high_prev;
      big_q          <= big_next;
      if (event_now) begin
        quiet_q <= '0;
      end else if (quiet_q != QUIET_W'(QUIET_CYCLES)) begin
        quiet_q <= quiet_q + 1'b1;
      end
      if (control.clear || decay_to_zero) begin
        low_q        <= '0;
        high_add_q   <= '0;
        high_carry_q <= 1'b0;
        high_zero_q  <= 1'b1;
      end else begin
        low_q        <= low_sum[SEG_W-1:0];
        high_add_q   <= high_operand;
        high_carry_q <= low_sum[SEG_W];
        high_zero_q  <= 1'b0;
      end
    end
  end

  // Source delays to the output adder
  seg_t source0_q[4];
  seg_t source1_q[5];
  seg_t source2_q[6];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source0_q <= '{default: '0};
      source1_q <= '{default: '0};
      source2_q <= '{default: '0};
    end else begin
      source0_q[0] <= segment(source, 0);
      source1_q[0] <= segment(source, 1);
      source2_q[0] <= segment(source, 2);
      for (int unsigned i = 1; i < 4; i++) source0_q[i] <= source0_q[i-1];
      for (int unsigned i = 1; i < 5; i++) source1_q[i] <= source1_q[i-1];
      for (int unsigned i = 1; i < 6; i++) source2_q[i] <= source2_q[i-1];
    end
  end

  // Output adder with registered carries
  logic [SEG_W:0] out0_sum;
  logic [SEG_W:0] out1_sum;
  seg_t           out0_q        [3];
  logic           out_carry0_q;
  seg_t           out1_q        [2];
  logic           out_carry1_q;
  logic           offset_sign_q;
  seg_t           out2_q;
  logic           nonzero_q     [2];

  assign out0_sum = {1'b0, source0_q[3]} + {1'b0, low_q};
  assign out1_sum = {1'b0, source1_q[4]} + {1'b0, high_q} + (SEG_W + 1)'(out_carry0_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out0_q        <= '{default: '0};
      out_carry0_q  <= 1'b0;
      out1_q        <= '{default: '0};
      out_carry1_q  <= 1'b0;
      offset_sign_q <= 1'b0;
      out2_q        <= '0;
      nonzero_q     <= '{default: 1'b0};
    end else begin
      out0_q[0]     <= out0_sum[SEG_W-1:0];
      out_carry0_q  <= out0_sum[SEG_W];
      out0_q[1]     <= out0_q[0];
      out0_q[2]     <= out0_q[1];
      out1_q[0]     <= out1_sum[SEG_W-1:0];
      out_carry1_q  <= out1_sum[SEG_W];
      offset_sign_q <= high_q[SEG_W-1];
      out1_q[1]     <= out1_q[0];
      out2_q        <= source2_q[5] + {SEG_W{offset_sign_q}} + SEG_W'(out_carry1_q);
      // The offset in high_q and low_d_q reaches the candidate two cycles later
      nonzero_q[0]  <= (high_q != '0) || (low_d_q != '0);
      nonzero_q[1]  <= nonzero_q[0];
    end
  end

  // Valid and status in step with the candidate
  typedef struct packed {
    logic valid;
    logic [STATUS_IN_W-1:0] status;
  } tag_t;

  tag_t tag_q[OUT_DELAY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_q <= '{default: '0};
    end else begin
      tag_q[0] <= {source_valid, status};
      for (int unsigned i = 1; i < OUT_DELAY; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
    end
  end

  // Monotonic guard. An invalid candidate is never taken, so the output keeps its last
  // valid value across a gap, and the first valid value after the gap is guarded against
  // it like any other. A reload that lands below the old output is therefore held.
  time_t                 candidate;
  tag_t                  candidate_tag;
  logic                  hold;
  logic                  take;
  logic  [STRETCH_W-1:0] stretch_q;

  assign candidate     = {out2_q, out1_q[1], out0_q[2]};
  assign candidate_tag = tag_q[OUT_DELAY-1];
  assign hold          = candidate_tag.valid && (candidate < out_time);
  assign take          = candidate_tag.valid && !hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_time   <= '0;
      out_valid  <= 1'b0;
      out_status <= '0;
      stretch_q  <= '0;
    end else begin
      if (take) begin
        out_time <= candidate;
      end
      out_valid               <= candidate_tag.valid;
      out_status.on_secondary <= candidate_tag.status[0];
      out_status.both_bad     <= candidate_tag.status[1];
      out_status.holdover     <= candidate_tag.status[2];
      out_status.lockout      <= candidate_tag.status[3];
      out_status.decaying     <= nonzero_q[1];
      out_status.guard_hold   <= hold;
      if (hold) begin
        stretch_q <= STRETCH_W'(FAULT_STRETCH);
      end else if (stretch_q != '0) begin
        stretch_q <= stretch_q - 1'b1;
      end
    end
  end

  assign monotonic_fault = stretch_q != '0;

endmodule

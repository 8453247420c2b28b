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
  seg_t           pi0_q        [2];
  seg_t           ip0_q        [2];
  logic           pi_borrow0_q;
  logic           ip_borrow0_q;
  seg_t           pi1_q;
  seg_t           ip1_q;
  logic           pi_borrow1_q;
  logic           ip_borrow1_q;
  seg_t           pri1_q;
  seg_t           int1_q;
  seg_t           pri2_q;
  seg_t           int2_q;
  seg_t           pi2_q;
  seg_t           ip2_q;

  assign pi0 = {1'b0, segment(pri_time, 0)} - {1'b0, segment(int_time, 0)};
  assign ip0 = {1'b0, segment(int_time, 0)} - {1'b0, segment(pri_time, 0)};
  assign pi1 = {1'b0, pri1_q} - {1'b0, int1_q} - (SEG_W + 1)'(pi_borrow0_q);
  assign ip1 = {1'b0, int1_q} - {1'b0, pri1_q} - (SEG_W + 1)'(ip_borrow0_q);

  // A gap beyond 2^30 ns is clipped, and the output then steps by the rest. The top
  // segment is subtracted a cycle early without its borrow, so the clip needs only
  // compares of that difference with 0, 1 and -1 once the borrow is known.
  function automatic logic top_fits(seg_t diff, logic borrow, seg_t middle);
    logic top_zero;
    logic top_ones;
    top_zero = borrow ? (diff == SEG_W'(1)) : (diff == '0);
    top_ones = borrow ? (diff == '0) : (diff == '1);
    return (middle[SEG_W-1] ? top_ones : top_zero) && (middle[SEG_W-1] == middle[SEG_W-2]);
  endfunction

  function automatic logic top_negative(seg_t diff, logic borrow);
    if (borrow) begin
      return (diff[SEG_W-1] && (diff[SEG_W-2:0] != '0)) || (diff == '0);
    end
    return diff[SEG_W-1];
  endfunction

  logic [2*SEG_W-1:0] gap_pi;
  logic [2*SEG_W-1:0] gap_ip;
  logic [2*SEG_W-1:0] gap_pi_q;
  logic [2*SEG_W-1:0] gap_ip_q;

  always_comb begin
    if (top_fits(pi2_q, pi_borrow1_q, pi1_q)) begin
      gap_pi = {pi1_q, pi0_q[1]};
    end else begin
      gap_pi = top_negative(pi2_q, pi_borrow1_q) ? GAP_MIN : GAP_MAX;
    end
    if (top_fits(ip2_q, ip_borrow1_q, ip1_q)) begin
      gap_ip = {ip1_q, ip0_q[1]};
    end else begin
      gap_ip = top_negative(ip2_q, ip_borrow1_q) ? GAP_MIN : GAP_MAX;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pi0_q        <= '{default: '0};
      ip0_q        <= '{default: '0};
      pi_borrow0_q <= 1'b0;
      ip_borrow0_q <= 1'b0;
      pi1_q        <= '0;
      ip1_q        <= '0;
      pi_borrow1_q <= 1'b0;
      ip_borrow1_q <= 1'b0;
      gap_pi_q     <= '0;
      gap_ip_q     <= '0;
      pri1_q       <= '0;
      int1_q       <= '0;
      pri2_q       <= '0;
      int2_q       <= '0;
      pi2_q        <= '0;
      ip2_q        <= '0;
    end else begin
      pi0_q[0]     <= pi0[SEG_W-1:0];
      ip0_q[0]     <= ip0[SEG_W-1:0];
      pi0_q[1]     <= pi0_q[0];
      ip0_q[1]     <= ip0_q[0];
      pi_borrow0_q <= pi0[SEG_W];
      ip_borrow0_q <= ip0[SEG_W];
      pri1_q       <= segment(pri_time, 1);
      int1_q       <= segment(int_time, 1);
      pri2_q       <= segment(pri_time, 2);
      int2_q       <= segment(int_time, 2);
      pi2_q        <= pri2_q - int2_q;
      ip2_q        <= int2_q - pri2_q;
      pi1_q        <= pi1[SEG_W-1:0];
      ip1_q        <= ip1[SEG_W-1:0];
      pi_borrow1_q <= pi1[SEG_W];
      ip_borrow1_q <= ip1[SEG_W];
      gap_pi_q     <= gap_pi;
      gap_ip_q     <= gap_ip;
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

  // Controls delayed to the step decode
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
  control_t control_q  [DIFF_DELAY-1];
  logic     clear_q;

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
      clear_q   <= 1'b0;
    end else begin
      control_q[0] <= control_in;
      for (int unsigned i = 1; i < DIFF_DELAY - 1; i++) begin
        control_q[i] <= control_q[i-1];
      end
      clear_q <= control_q[DIFF_DELAY-2].clear;
    end
  end

  // Offset step decode, a cycle ahead. The operand selects, the event and the decay
  // decision are registered, so the step cycle starts its adders from flops.
  control_t               control_next;
  logic                   corr_next;
  logic                   event_next;
  logic                   full_next;
  logic                   quiet_next;
  logic                   sel_pi_q;
  logic                   sel_ip_q;
  logic                   sel_corr_q;
  seg_t                   corr_low_q;
  seg_t                   corr_high_q;
  logic                   event_q;
  logic                   decay_q;
  logic     [2*SEG_W-1:0] corr_wide;
  logic     [ STEP_W-1:0] step_q;
  logic     [QUIET_W-1:0] quiet_q;

  assign control_next = control_q[DIFF_DELAY-2];
  assign corr_next = control_next.corr_apply && control_next.on_secondary &&
      !control_next.to_secondary;
  assign event_next = control_next.clear || control_next.to_secondary ||
      control_next.to_primary || corr_next || (step != step_q);
  assign full_next = control_next.on_secondary ? control_next.int_full : pri_full_q[0];
  assign quiet_next = !event_q && (quiet_q >= QUIET_W'(QUIET_CYCLES - 1));
  assign corr_wide = {{(SEG_W - 16) {control_next.corr[31]}}, control_next.corr, 16'b0};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_pi_q    <= 1'b0;
      sel_ip_q    <= 1'b0;
      sel_corr_q  <= 1'b0;
      corr_low_q  <= '0;
      corr_high_q <= '0;
      event_q     <= 1'b0;
      decay_q     <= 1'b0;
    end else begin
      sel_pi_q   <= control_next.to_secondary;
      sel_ip_q   <= !control_next.to_secondary && control_next.to_primary;
      sel_corr_q <= !control_next.to_secondary && !control_next.to_primary && corr_next;
      if (!control_next.to_secondary && !control_next.to_primary && corr_next) begin
        corr_low_q  <= ~corr_wide[SEG_W-1:0];
        corr_high_q <= ~corr_wide[2*SEG_W-1:SEG_W];
      end else begin
        corr_low_q  <= '0;
        corr_high_q <= '0;
      end
      event_q <= event_next;
      decay_q <= !event_next && full_next && quiet_next;
    end
  end

  // Offset step
  seg_t               low_q;
  seg_t               low_d_q;
  seg_t               high_q;
  seg_t               high_add_q;
  logic               high_carry_q;
  logic               high_zero_q;
  logic               big_q;
  logic [STEP3_W-1:0] step3_q;
  logic [ STEP_W-1:0] step_negated_q;
  seg_t               high_prev;
  logic               negative;
  seg_t               event_operand;
  seg_t               event_high;
  logic [    SEG_W:0] event_sum;
  logic [    SEG_W:0] decay_down;
  logic [    SEG_W:0] decay_up;
  logic [    SEG_W:0] decay_sum;
  logic               decay_to_zero;
  logic               zero;
  logic [STEP3_W-1:0] big_sum;
  logic               big_next;

  assign high_prev = high_zero_q ? '0 : high_q + high_add_q + SEG_W'(high_carry_q);
  assign negative = high_q[SEG_W-1];

  // Events and the decay each have their own adder
  assign event_operand = ({SEG_W{sel_pi_q}} & gap_pi_q[SEG_W-1:0]) |
      ({SEG_W{sel_ip_q}} & gap_ip_q[SEG_W-1:0]) | corr_low_q;
  assign event_high = ({SEG_W{sel_pi_q}} & gap_pi_q[2*SEG_W-1:SEG_W]) |
      ({SEG_W{sel_ip_q}} & gap_ip_q[2*SEG_W-1:SEG_W]) | corr_high_q;
  assign event_sum = {1'b0, low_q} + {1'b0, event_operand} + (SEG_W + 1)'(sel_corr_q);
  assign decay_down = {1'b0, low_q} + {1'b0, ~step_q} + (SEG_W + 1)'(1);
  assign decay_up = {1'b0, low_q} + {1'b0, step_q};
  assign decay_sum = negative ? decay_up : decay_down;

  // Near zero the last step takes the exact remainder. The magnitude test looks three
  // cycles back with three steps of margin, so it never needs the high segment of the
  // current cycle. After any other change, a new slew step included, the decay waits
  // until the test has settled. A negative offset ends at zero when the sum passes 2^32,
  // which we tell from the carry and a compare beside the adder.
  always_comb begin
    decay_to_zero = 1'b0;
    if (decay_q && !big_q) begin
      if (!negative) begin
        decay_to_zero = !decay_down[SEG_W];
      end else begin
        decay_to_zero = (low_q == '0) || (decay_up[SEG_W] && (low_q != step_negated_q));
      end
    end
  end

  assign zero = clear_q || decay_to_zero;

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
    end else begin
      step_q         <= step;
      step_negated_q <= -step;
      step3_q        <= STEP3_W'(step_q) + STEP3_W'({step_q, 1'b0});
      low_d_q        <= low_q;
      high_q         <= high_prev;
      big_q          <= big_next;
      if (event_q) begin
        quiet_q <= '0;
      end else if (quiet_q != QUIET_W'(QUIET_CYCLES)) begin
        quiet_q <= quiet_q + 1'b1;
      end
      // A clear or the end of the decay zeroes the low segment here and the high one
      // through high_zero_q, which overrides the add, so the adder inputs are left as
      // they are to keep that late decision off them.
      high_zero_q <= zero;
      if (decay_q) begin
        low_q        <= decay_to_zero ? '0 : decay_sum[SEG_W-1:0];
        high_add_q   <= {SEG_W{!negative}};
        high_carry_q <= decay_sum[SEG_W];
      end else begin
        low_q        <= clear_q ? '0 : event_sum[SEG_W-1:0];
        high_add_q   <= event_high;
        high_carry_q <= event_sum[SEG_W];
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
  seg_t           out0_q         [3];
  logic           out_carry0_q;
  seg_t           out1_q         [2];
  logic           out_carry1_q;
  logic           offset_sign_q;
  seg_t           out2_q;
  seg_t           source2_up_q;
  seg_t           source2_down_q;
  logic           nonzero_q      [2];

  assign out0_sum = {1'b0, source0_q[3]} + {1'b0, low_q};
  assign out1_sum = {1'b0, source1_q[4]} + {1'b0, high_q} + (SEG_W + 1)'(out_carry0_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out0_q         <= '{default: '0};
      out_carry0_q   <= 1'b0;
      out1_q         <= '{default: '0};
      out_carry1_q   <= 1'b0;
      offset_sign_q  <= 1'b0;
      out2_q         <= '0;
      source2_up_q   <= '0;
      source2_down_q <= '0;
      nonzero_q      <= '{default: 1'b0};
    end else begin
      out0_q[0]      <= out0_sum[SEG_W-1:0];
      out_carry0_q   <= out0_sum[SEG_W];
      out0_q[1]      <= out0_q[0];
      out0_q[2]      <= out0_q[1];
      out1_q[0]      <= out1_sum[SEG_W-1:0];
      out_carry1_q   <= out1_sum[SEG_W];
      offset_sign_q  <= high_q[SEG_W-1];
      out1_q[1]      <= out1_q[0];
      // The top segment adds -1, 0 or +1, formed a cycle ahead
      source2_up_q   <= source2_q[4] + 1'b1;
      source2_down_q <= source2_q[4] - 1'b1;
      unique case ({
        offset_sign_q, out_carry1_q
      })
        2'b01:   out2_q <= source2_up_q;
        2'b10:   out2_q <= source2_down_q;
        default: out2_q <= source2_q[5];
      endcase
      // The offset in high_q and low_d_q reaches the candidate two cycles later
      nonzero_q[0] <= (high_q != '0) || (low_d_q != '0);
      nonzero_q[1] <= nonzero_q[0];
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

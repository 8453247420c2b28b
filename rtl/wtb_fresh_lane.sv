// Checker lane of the freshness unit. It visits its channels in a fixed rotation, one per cycle,
// takes the held event of the visited channel, and judges it over three pipeline stages: the
// interval in two registered 32-bit halves, then the limit compares, then the new alarm and state,
// which is written back to the channel. The rotation is longer than the pipeline, so a channel's
// write-back lands before its next visit. The lateness of the open interval is decided by the
// channel in every cycle; the lane reads it one cycle after the visit, so it covers every cycle
// up to the visit, and raises the alarm for it after the event's judgement. Lateness of the
// interval that the event closed comes with the event and is raised before its judgement.
module wtb_fresh_lane
  import wtb_fresh_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  fresh_time_t                            now,
    input  logic                                   suspended,
    input  fresh_view_t  [FRESH_LANE_CHANNELS-1:0] views,
    input  logic         [FRESH_LANE_CHANNELS-1:0] late,
    output logic         [FRESH_LANE_CHANNELS-1:0] take,
    output logic         [FRESH_LANE_CHANNELS-1:0] wb_valid,
    output fresh_state_t                           wb_state,
    output logic                                   wb_pulse
);

  typedef logic [FRESH_LANE_IDX_W-1:0] index_t;
  localparam int unsigned HALF_W = FRESH_TIME_W / 2;

  // Rotation
  index_t rotation_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rotation_q <= '0;
    end else begin
      rotation_q <= rotation_q + 1'b1;
    end
  end

  always_comb begin
    take = '0;
    take[rotation_q] = 1'b1;
  end

  // Stage 1: visited channel
  logic        s1_valid_q;
  index_t      s1_index_q;
  fresh_view_t s1_view_q;
  fresh_time_t s1_now_q;
  logic        s1_suspended_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q     <= 1'b0;
      s1_index_q     <= '0;
      s1_view_q      <= '0;
      s1_now_q       <= '0;
      s1_suspended_q <= 1'b0;
    end else begin
      s1_valid_q     <= 1'b1;
      s1_index_q     <= rotation_q;
      s1_view_q      <= views[rotation_q];
      s1_now_q       <= now;
      s1_suspended_q <= suspended;
    end
  end

  // Interval halves, sequence and CRC
  fresh_time_t               end_stamp;
  logic         [  HALF_W:0] diff_lo;
  logic         [HALF_W-1:0] diff_hi;
  fresh_seq_t                seq_next;
  fresh_count_t              repeats_next;

  assign end_stamp = s1_view_q.slot.evt.stamp;
  assign diff_lo = {1'b0, end_stamp[HALF_W-1:0]} - {1'b0, s1_view_q.state.open_stamp[HALF_W-1:0]};
  assign diff_hi = end_stamp[FRESH_TIME_W-1:HALF_W] -
      s1_view_q.state.open_stamp[FRESH_TIME_W-1:HALF_W];
  assign seq_next = s1_view_q.state.last_seq + 1'b1;
  assign repeats_next = (s1_view_q.state.repeats == '1) ? s1_view_q.state.repeats :
      s1_view_q.state.repeats + 1'b1;

  // Stage 2
  logic                      s2_valid_q;
  index_t                    s2_index_q;
  fresh_view_t               s2_view_q;
  fresh_time_t               s2_now_q;
  logic                      s2_suspended_q;
  logic         [HALF_W-1:0] s2_diff_lo_q;
  logic                      s2_borrow_q;
  logic         [HALF_W-1:0] s2_diff_hi_q;
  fresh_seq_t                s2_seq_next_q;
  logic                      s2_seq_bad_q;
  logic                      s2_crc_same_q;
  fresh_count_t              s2_repeats_next_q;
  logic                      s2_late_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_q        <= 1'b0;
      s2_index_q        <= '0;
      s2_view_q         <= '0;
      s2_now_q          <= '0;
      s2_suspended_q    <= 1'b0;
      s2_diff_lo_q      <= '0;
      s2_borrow_q       <= 1'b0;
      s2_diff_hi_q      <= '0;
      s2_seq_next_q     <= '0;
      s2_seq_bad_q      <= 1'b0;
      s2_crc_same_q     <= 1'b0;
      s2_repeats_next_q <= '0;
      s2_late_q         <= 1'b0;
    end else begin
      s2_valid_q        <= s1_valid_q;
      s2_index_q        <= s1_index_q;
      s2_view_q         <= s1_view_q;
      s2_now_q          <= s1_now_q;
      s2_suspended_q    <= s1_suspended_q;
      s2_diff_lo_q      <= diff_lo[HALF_W-1:0];
      s2_borrow_q       <= diff_lo[HALF_W];
      s2_diff_hi_q      <= diff_hi;
      s2_seq_next_q     <= seq_next;
      s2_seq_bad_q      <= s1_view_q.slot.evt.seq != seq_next;
      s2_crc_same_q     <= s1_view_q.slot.evt.crc == s1_view_q.state.last_crc;
      s2_repeats_next_q <= repeats_next;
      s2_late_q         <= late[s1_index_q];
    end
  end

  // Limit compares. The interval is at least 2^32 ns unless its high half is zero after the
  // borrow of the low half.
  logic interval_big;

  assign interval_big = s2_borrow_q ? (s2_diff_hi_q != HALF_W'(1)) : (s2_diff_hi_q != '0);

  // Stage 3
  logic         s3_valid_q;
  index_t       s3_index_q;
  fresh_event_t s3_event_q;
  fresh_state_t s3_state_q;
  logic         s3_broken_q;
  fresh_time_t  s3_now_q;
  logic         s3_suspended_q;
  logic         s3_big_q;
  logic         s3_below_min_q;
  logic         s3_above_max_q;
  fresh_seq_t   s3_seq_next_q;
  logic         s3_seq_bad_q;
  logic         s3_crc_same_q;
  fresh_count_t s3_repeats_next_q;
  logic         s3_late_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_q        <= 1'b0;
      s3_index_q        <= '0;
      s3_event_q        <= '0;
      s3_state_q        <= '0;
      s3_broken_q       <= 1'b0;
      s3_now_q          <= '0;
      s3_suspended_q    <= 1'b0;
      s3_big_q          <= 1'b0;
      s3_below_min_q    <= 1'b0;
      s3_above_max_q    <= 1'b0;
      s3_seq_next_q     <= '0;
      s3_seq_bad_q      <= 1'b0;
      s3_crc_same_q     <= 1'b0;
      s3_repeats_next_q <= '0;
      s3_late_q         <= 1'b0;
    end else begin
      s3_valid_q        <= s2_valid_q;
      s3_index_q        <= s2_index_q;
      s3_event_q        <= s2_view_q.slot.evt;
      s3_state_q        <= s2_view_q.state;
      s3_broken_q       <= s2_view_q.broken;
      s3_now_q          <= s2_now_q;
      s3_suspended_q    <= s2_suspended_q;
      s3_big_q          <= interval_big;
      s3_below_min_q    <= s2_diff_lo_q < s2_view_q.slot.min_interval;
      s3_above_max_q    <= s2_diff_lo_q > s2_view_q.slot.max_interval;
      s3_seq_next_q     <= s2_seq_next_q;
      s3_seq_bad_q      <= s2_seq_bad_q;
      s3_crc_same_q     <= s2_crc_same_q;
      s3_repeats_next_q <= s2_repeats_next_q;
      s3_late_q         <= s2_late_q;
    end
  end

  // Judgement
  fresh_event_t slot;
  fresh_state_t state;
  logic         event_in;
  logic         timed;
  logic         interval_check;
  logic         history_check;
  logic         reopen;
  logic         late_before;
  fresh_state_t prior;
  fresh_cause_t fails;
  fresh_state_t next;

  assign slot = s3_event_q;
  assign state = s3_state_q;
  assign event_in = slot.valid;
  assign timed = event_in && !slot.untimed;
  assign interval_check = timed && !slot.broken && state.open;
  assign history_check = event_in && !slot.heartbeat && state.history;
  assign reopen = s3_broken_q && !s3_suspended_q && (state.armed || event_in);
  assign late_before = event_in && slot.late;

  always_comb begin
    fails.early    = interval_check && !state.early_skip && !s3_big_q && s3_below_min_q;
    fails.late     = interval_check && (s3_big_q || s3_above_max_q);
    fails.seq_skip = history_check && slot.seq_check && s3_seq_bad_q;
    fails.frozen   = history_check && s3_crc_same_q && (s3_repeats_next_q > slot.crc_limit);
    fails.overrun  = event_in && slot.overrun;
  end

  // The interval that the event closes went late after the last visit: the alarm rises before
  // the event is judged. If the event then ends it, the channel shows the raised alarm for one
  // cycle before the final state (wb_pulse).
  always_comb begin
    prior = state;
    if (late_before) begin
      prior.alarm = 1'b1;
      prior.cause = (state.alarm ? state.cause : '0) | FRESH_CAUSE_LATE;
    end
  end

  always_comb begin
    next = prior;

    // Open interval
    if (reopen) begin
      next.open       = 1'b1;
      next.open_stamp = s3_now_q;
      next.early_skip = 1'b1;
    end else if (timed) begin
      next.open       = 1'b1;
      next.open_stamp = slot.stamp;
      next.early_skip = 1'b0;
    end

    // Sequence and CRC history
    if (event_in) begin
      next.armed = 1'b1;
      if (slot.heartbeat) begin
        next.last_seq = s3_seq_next_q;
        next.repeats  = '0;
      end else begin
        next.history  = 1'b1;
        next.last_seq = slot.seq;
        next.last_crc = slot.crc;
        next.repeats  = (history_check && s3_crc_same_q) ? s3_repeats_next_q : '0;
      end
    end

    // Alarm and causes
    if (fails != '0) begin
      next.alarm = 1'b1;
      next.cause = (prior.alarm ? prior.cause : '0) | fails;
    end else if (event_in) begin
      next.alarm = 1'b0;
      next.cause = '0;
    end

    // Lateness of the open interval in any cycle up to the visit
    if (s3_late_q) begin
      next.cause = (next.alarm ? next.cause : '0) | FRESH_CAUSE_LATE;
      next.alarm = 1'b1;
    end
  end

  always_comb begin
    wb_valid = '0;
    wb_valid[s3_index_q] = s3_valid_q;
  end

  assign wb_state = next;
  assign wb_pulse = late_before && !next.alarm;

endmodule

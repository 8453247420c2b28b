// One freshness channel: event capture, the held event, the lateness of the open interval and
// the judged state. The toggle is synchronized and each change captures sequence, CRC and
// timestamp into a one-event slot, which the channel's checker lane takes at its next visit. The
// lane writes the judged state back three cycles after the visit. The limits of the open interval
// are loosened in every cycle towards the active set, so an interval is judged against the
// loosest set seen while it was open.
//
// The channel decides in every cycle whether its open interval is late, against the limit and
// the suspension of that cycle, over two pipeline stages. The lane reads that lateness one cycle
// after its visit, so it covers every cycle up to the visit, and a looser limit or a suspension
// that comes after a late cycle cannot hide it. Lateness of an interval that an event closes
// before the next visit travels with the event in the slot.
module wtb_fresh_chan
  import wtb_pkg::*;
  import wtb_fresh_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  fresh_cfg_t   cfg,
    input  fresh_time_t  now,
    input  logic         suspended,
    input  logic         evt_tgl,
    input  fresh_seq_t   evt_seq,
    input  fresh_crc_t   evt_crc,
    input  logic         heartbeat,
    input  logic         take,
    input  logic         wb_valid,
    input  fresh_state_t wb_state,
    input  logic         wb_pulse,
    output fresh_view_t  view,
    output logic         late,
    output fresh_shown_t shown
);

  localparam int unsigned HALF_W = FRESH_TIME_W / 2;

  // Toggle edge
  logic tgl_sync;
  logic tgl_prev_q;

  wtb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_tgl_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (evt_tgl),
      .q    (tgl_sync)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tgl_prev_q <= 1'b0;
    end else begin
      tgl_prev_q <= tgl_sync;
    end
  end

  // Disable or a change of mode restarts the channel
  logic heartbeat_mode_q;
  logic restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      heartbeat_mode_q <= 1'b0;
    end else begin
      heartbeat_mode_q <= cfg.heartbeat;
    end
  end

  assign restart = !cfg.enable || (cfg.heartbeat != heartbeat_mode_q);

  // Event seen
  logic seen;

  assign seen = !restart && (cfg.heartbeat ? heartbeat : (tgl_sync != tgl_prev_q));

  // Limits of the open interval
  fresh_limit_t min_q;
  fresh_limit_t max_q;
  fresh_limit_t min_loose;
  fresh_limit_t max_loose;

  assign min_loose = (cfg.min_interval < min_q) ? cfg.min_interval : min_q;
  assign max_loose = (cfg.max_interval > max_q) ? cfg.max_interval : max_q;

  // Held event
  fresh_slot_t slot_q;
  logic        broken_q;
  logic        accept;
  logic        reopen;
  logic        late_any;
  logic        late_move;

  assign accept = seen && (!slot_q.evt.valid || take);
  assign reopen = take && broken_q && !suspended;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      slot_q <= '0;
    end else if (accept) begin
      slot_q.evt.valid     <= 1'b1;
      slot_q.evt.late      <= late_move && late_any;
      slot_q.evt.heartbeat <= cfg.heartbeat;
      slot_q.evt.untimed   <= suspended;
      slot_q.evt.broken    <= broken_q || suspended;
      slot_q.evt.overrun   <= 1'b0;
      slot_q.evt.seq_check <= cfg.seq_check;
      slot_q.evt.crc_limit <= cfg.crc_limit;
      slot_q.evt.seq       <= evt_seq;
      slot_q.evt.crc       <= evt_crc;
      slot_q.evt.stamp     <= now;
      slot_q.min_interval  <= min_loose;
      slot_q.max_interval  <= max_loose;
    end else if (seen) begin
      slot_q.evt.overrun <= 1'b1;
    end else if (take) begin
      slot_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart || accept || reopen) begin
      min_q <= cfg.min_interval;
      max_q <= cfg.max_interval;
    end else begin
      min_q <= min_loose;
      max_q <= max_loose;
    end
  end

  // Suspended time breaks the open interval until an event or a visit reopens it. A restart
  // leaves the flag alone, because it has no effect before the channel's first event.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      broken_q <= 1'b0;
    end else if (suspended) begin
      broken_q <= 1'b1;
    end else if (accept || take) begin
      broken_q <= 1'b0;
    end
  end

  // Open interval, as the lane writes it back: opened by an event seen outside a suspension, or
  // at the visit that ends a suspension of a channel that has seen an event
  fresh_state_t state_q;
  logic         iv_open_q;
  fresh_time_t  iv_stamp_q;
  logic         iv_start;

  assign iv_start = (accept && !suspended) || (reopen && (state_q.armed || slot_q.evt.valid));

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      iv_open_q  <= 1'b0;
      iv_stamp_q <= '0;
    end else if (iv_start) begin
      iv_open_q  <= 1'b1;
      iv_stamp_q <= now;
    end
  end

  // Lateness of the open interval in every cycle: the interval in a registered low half and two
  // flags of the high half with the limit of that cycle, then the compare. The cycle of an event
  // is checked too, against the interval the event closes. Suspended time and a broken interval
  // are not checked.
  logic              late_chk;
  logic              late_chk_q;
  logic [  HALF_W:0] late_lo_q;
  logic              late_hi_same_q;
  logic              late_hi_next_q;
  fresh_limit_t      late_max_q;
  logic              late_big;
  logic              late_now;
  logic              late_q;
  logic              take_q;

  assign late_chk = iv_open_q && !broken_q && !suspended && !restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_chk_q     <= 1'b0;
      late_lo_q      <= '0;
      late_hi_same_q <= 1'b0;
      late_hi_next_q <= 1'b0;
      late_max_q     <= '0;
    end else begin
      late_chk_q     <= late_chk;
      late_lo_q      <= {1'b0, now[HALF_W-1:0]} - {1'b0, iv_stamp_q[HALF_W-1:0]};
      late_hi_same_q <= now[FRESH_TIME_W-1:HALF_W] == iv_stamp_q[FRESH_TIME_W-1:HALF_W];
      late_hi_next_q <= now[FRESH_TIME_W-1:HALF_W] == iv_stamp_q[FRESH_TIME_W-1:HALF_W] + 1'b1;
      late_max_q     <= max_loose;
    end
  end

  // The interval is at least 2^32 ns unless its high half is zero after the borrow of the low half
  assign late_big = late_lo_q[HALF_W] ? !late_hi_next_q : !late_hi_same_q;
  assign late_now = late_chk_q && (late_big || (late_lo_q[HALF_W-1:0] > late_max_q));

  // Lateness the lane has not read yet. The lane reads it in the cycle after its visit. An event
  // that closes the interval outside that reach takes it into the slot.
  assign late_any  = late_q || late_now;
  assign late_move = accept && !take && !take_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_q <= 1'b0;
    end else begin
      take_q <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      late_q <= 1'b0;
    end else if (take_q || late_move) begin
      late_q <= 1'b0;
    end else begin
      late_q <= late_any;
    end
  end

  // Judged state. A restart between a visit and its write-back makes that write-back stale.
  logic         stale_q;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      stale_q <= 1'b1;
    end else if (take) begin
      stale_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      state_q <= '0;
    end else if (wb_valid && !stale_q) begin
      state_q <= wb_state;
    end
  end

  // A write-back that raised the alarm for a late interval and then ended it with the event that
  // closed the interval shows the raised alarm, with the previous event, for one cycle first, so
  // that the alarm rises within its bound and is never lost.
  logic         pulse_q;
  fresh_cause_t pulse_cause_q;
  fresh_count_t pulse_repeats_q;
  fresh_seq_t   pulse_seq_q;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      pulse_q         <= 1'b0;
      pulse_cause_q   <= '0;
      pulse_repeats_q <= '0;
      pulse_seq_q     <= '0;
    end else begin
      pulse_q <= wb_valid && !stale_q && wb_pulse;
      if (wb_valid && !stale_q && wb_pulse) begin
        pulse_cause_q   <= (state_q.alarm ? state_q.cause : '0) | FRESH_CAUSE_LATE;
        pulse_repeats_q <= state_q.repeats;
        pulse_seq_q     <= state_q.last_seq;
      end
    end
  end

  always_comb begin
    shown.armed = state_q.armed;
    if (pulse_q) begin
      shown.alarm    = 1'b1;
      shown.cause    = pulse_cause_q;
      shown.repeats  = pulse_repeats_q;
      shown.last_seq = pulse_seq_q;
    end else begin
      shown.alarm    = state_q.alarm;
      shown.cause    = state_q.cause;
      shown.repeats  = state_q.repeats;
      shown.last_seq = state_q.last_seq;
    end
  end

  assign view.slot = slot_q;
  assign view.state = state_q;
  assign view.broken = broken_q;
  assign late = late_any;

endmodule

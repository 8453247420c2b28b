// One freshness channel: event capture, the held event and the judged state. The toggle is
// synchronized and each change captures sequence, CRC and timestamp into a one-event slot, which
// the channel's checker lane takes at its next visit. The lane writes the judged state back three
// cycles after the visit. The limits of the open interval are loosened in every cycle towards the
// active set, so an interval is judged against the loosest set seen while it was open.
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
    output fresh_view_t  view
);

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

  assign accept = seen && (!slot_q.evt.valid || take);
  assign reopen = take && broken_q && !suspended;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      slot_q <= '0;
    end else if (accept) begin
      slot_q.evt.valid     <= 1'b1;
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

  // Suspended time breaks the open interval until an event or a visit reopens it
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      broken_q <= 1'b0;
    end else if (suspended) begin
      broken_q <= 1'b1;
    end else if (accept || take) begin
      broken_q <= 1'b0;
    end
  end

  // Judged state. A restart between a visit and its write-back makes that write-back stale.
  fresh_state_t state_q;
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

  assign view.slot = slot_q;
  assign view.state = state_q;
  assign view.broken = broken_q;
  assign view.max_interval = max_loose;

endmodule

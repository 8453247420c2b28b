// Snapshot pairs, clk_sys levels and sys-side fault events into clk_ref. On each observed
// snapshot tick clk_sys loads a holding register and toggles a flag, and clk_ref takes the
// register one cycle after the synchronized flag changes. The register is left alone for at least
// GUARD_TICKS observed ticks after a load or a reset, which keeps it stable until clk_ref
// has read it even around resets and clock stalls. Beside the pairs we send a free-running
// Gray activity code and a toggle per clk_ref stall that clk_sys declares, which the detector
// needs for its lost clk_sys check.
module wtb_snap_bridge
  import wtb_pkg::*;
(
    input logic              clk_sys,
    input logic              rst_sys_n,
    input logic              clk_ref,
    input logic              rst_ref_n,
    input logic              rst_sys_pin_n,
          wtb_tick_if.sink   tick_in,
    input time_t             pri_time,
    input time_t             src_time,
    input logic              on_secondary,
    input logic              span,
    input logic              ref_lost,
    input logic              src_valid,
    input logic              src_stale,
    input fault_vec_t        sys_faults,
          wtb_snap_if.bridge snap_out
);

  // Five observed ticks are at least 77 ns apart even with both clocks 3% off, which
  // covers the 60 ns that clk_ref needs from a flag toggle to its read.
  localparam int unsigned GUARD_TICKS = 5;
  localparam int unsigned GUARD_W = $clog2(GUARD_TICKS + 1);
  localparam int unsigned FILL_CYCLES = 3;

  function automatic logic [ACT_CODE_W-1:0] to_gray(logic [ACT_CODE_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  // Free-running cycle count
  logic [SYS_CNT_W-1:0] sys_count_q;

  always_ff @(posedge clk_sys) begin
    if (!rst_sys_n) begin
      sys_count_q <= '0;
    end else begin
      sys_count_q <= sys_count_q + 1'b1;
    end
  end

  // Load guard
  logic [GUARD_W-1:0] guard_q;
  logic               guard_open;
  logic               snap_tick;
  logic               load;

  assign guard_open = guard_q == GUARD_W'(GUARD_TICKS);
  assign snap_tick  = tick_in.tick && (tick_in.tick_num[SNAP_TICKS_LOG2-1:0] == '0);
  assign load       = snap_tick && guard_open;

  always_ff @(posedge clk_sys) begin
    if (!rst_sys_n) begin
      guard_q <= '0;
    end else if (load) begin
      guard_q <= '0;
    end else if (tick_in.tick && !guard_open) begin
      guard_q <= guard_q + 1'b1;
    end
  end

  // A clk_ref loss or a span between two loads is kept for the next load
  logic ref_lost_q;
  logic span_q;

  always_ff @(posedge clk_sys) begin
    if (!rst_sys_n) begin
      ref_lost_q <= 1'b0;
      span_q     <= 1'b1;
    end else if (load) begin
      ref_lost_q <= ref_lost;
      span_q     <= span;
    end else begin
      ref_lost_q <= ref_lost_q || ref_lost;
      span_q     <= span_q || span;
    end
  end

  // Holding register and flag. The register holds data only and is not reset, so a
  // sys reset that toggles the flag makes clk_ref read the last pair again instead of a
  // register that changes under its read.
  snap_t hold_q;
  logic  flag_q;

  always_ff @(posedge clk_sys) begin
    if (load) begin
      hold_q.tick         <= tick_in.tick_num;
      hold_q.span         <= span || span_q;
      hold_q.ref_lost     <= ref_lost || ref_lost_q;
      hold_q.src_valid    <= src_valid;
      hold_q.src_stale    <= src_stale;
      hold_q.on_secondary <= on_secondary;
      hold_q.sys_count    <= sys_count_q;
      hold_q.pri_time     <= pri_time;
      hold_q.src_time     <= src_time;
    end
  end

  always_ff @(posedge clk_sys) begin
    if (!rst_sys_n) begin
      flag_q <= 1'b0;
    end else if (load) begin
      flag_q <= !flag_q;
    end
  end

  // Activity code
  logic [ACT_CODE_W-1:0] act_count_q;
  logic [ACT_CODE_W-1:0] act_gray_q;
  logic [ACT_CODE_W-1:0] act_count_next;

  assign act_count_next = act_count_q + 1'b1;

  always_ff @(posedge clk_sys) begin
    if (!rst_sys_n) begin
      act_count_q <= '0;
      act_gray_q  <= '0;
    end else begin
      act_count_q <= act_count_next;
      act_gray_q  <= to_gray(act_count_next);
    end
  end

  // One toggle per declared clk_ref stall. It changes at most LOST_REF + 5 cycles (29) after
  // the last clk_ref edge, so it has settled before the restart edge of every gap of 31 cycles
  // or more, the shortest that can wrap the activity code.
  logic stall_seen_q;
  logic gap_tgl_q;

  always_ff @(posedge clk_sys) begin
    if (!rst_sys_n) begin
      stall_seen_q <= 1'b0;
      gap_tgl_q    <= 1'b0;
    end else begin
      stall_seen_q <= ref_lost;
      if (ref_lost && !stall_seen_q) begin
        gap_tgl_q <= !gap_tgl_q;
      end
    end
  end

  // Flag into clk_ref
  logic flag_sync;

  wtb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_flag_sync (
      .clk  (clk_ref),
      .rst_n(rst_ref_n),
      .d    (flag_q),
      .q    (flag_sync)
  );

  // After a ref reset the synchronizer output is taken as the starting flag without a
  // pulse, because a pair captured before the reset belongs to the old tick count.
  // A clk_sys reset within a clk_ref cycle of a load toggles the flag straight back. We drop
  // the second change, which would only repeat the pair of the first, so snap_valid stays a
  // single-cycle pulse.
  logic [FILL_CYCLES-1:0] fill_q;
  logic                   flag_seen_q;
  logic                   flag_changed;
  logic                   snap_valid_q;

  assign flag_changed = fill_q[FILL_CYCLES-1] && (flag_sync != flag_seen_q) && !snap_valid_q;

  always_ff @(posedge clk_ref) begin
    if (!rst_ref_n) begin
      fill_q      <= '0;
      flag_seen_q <= 1'b0;
    end else begin
      fill_q      <= {fill_q[FILL_CYCLES-2:0], 1'b1};
      flag_seen_q <= flag_sync;
    end
  end

  // Snapshot in clk_ref
  snap_t snap_q;

  always_ff @(posedge clk_ref) begin
    if (!rst_ref_n) begin
      snap_valid_q <= 1'b0;
      snap_q       <= '0;
    end else begin
      snap_valid_q <= flag_changed;
      if (flag_changed) begin
        snap_q <= hold_q;
      end
    end
  end

  assign snap_out.snap_valid = snap_valid_q;
  assign snap_out.snap       = snap_q;

  // Activity code into clk_ref
  logic [ACT_CODE_W-1:0] act_sync;

  wtb_sync #(
      .WIDTH      (ACT_CODE_W),
      .RESET_VALUE('0)
  ) u_act_sync (
      .clk  (clk_ref),
      .rst_n(rst_ref_n),
      .d    (act_gray_q),
      .q    (act_sync)
  );

  assign snap_out.act_code = act_sync;

  // Gap toggle into clk_ref, sampled at the same edges as the activity code. A change marks the
  // one comparison of a sample from before the gap with one from after it.
  logic gap_sync;
  logic gap_seen_q;

  wtb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_gap_sync (
      .clk  (clk_ref),
      .rst_n(rst_ref_n),
      .d    (gap_tgl_q),
      .q    (gap_sync)
  );

  always_ff @(posedge clk_ref) begin
    if (!rst_ref_n) begin
      gap_seen_q <= 1'b0;
    end else begin
      gap_seen_q <= gap_sync;
    end
  end

  assign snap_out.ref_gap = gap_sync != gap_seen_q;

  // Fault events, one crossing per sys-side fault
  fault_vec_t fault_pulse;
  fault_vec_t unused_faults;

  assign unused_faults = sys_faults & ~SYS_FAULT_MASK;

  for (genvar bit_index = 0; bit_index < FAULT_N; bit_index++) begin : g_fault
    if (SYS_FAULT_MASK[bit_index]) begin : g_event
      wtb_event_bridge u_event (
          .clk_sys  (clk_sys),
          .rst_sys_n(rst_sys_n),
          .clk_ref  (clk_ref),
          .rst_ref_n(rst_ref_n),
          .level    (sys_faults[bit_index]),
          .pulse    (fault_pulse[bit_index])
      );
    end else begin : g_tie
      assign fault_pulse[bit_index] = 1'b0;
    end
  end

  assign snap_out.sys_faults = fault_pulse;

  // Sys reset pin into clk_ref
  logic sys_in_reset;

  wtb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sys_reset_sync (
      .clk  (clk_ref),
      .rst_n(rst_ref_n),
      .d    (!rst_sys_pin_n),
      .q    (sys_in_reset)
  );

  assign snap_out.sys_in_reset = sys_in_reset;

endmodule

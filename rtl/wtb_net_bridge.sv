// Network time samples into clk_ref. clk_net follows the Gray tick count of the tick bridge, and
// on every snapshot tick it captures the network time into a holding register and toggles a flag,
// which clk_ref synchronizes before it reads the register. Beside the samples we carry a Gray
// activity code of clk_net, net_valid and the clk_net reset level, so clk_ref can tell a stopped,
// reset or unlocked network clock.
module wtb_net_bridge
  import wtb_pkg::*;
(
    input logic                              clk_net,
    input logic                              rst_net_n,
    input logic                              rst_net_pin_n,
    input logic             [ NET_SEC_W-1:0] net_sec,
    input logic             [NET_NSEC_W-1:0] net_nsec,
    input logic                              net_valid,
    input logic                              clk_ref,
    input logic                              rst_ref_n,
    input tick_num_t                         tick_gray,
          wtb_net_if.bridge                  net_out
);

  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned ARM_STEPS = 2;
  localparam int unsigned STEP_CNT_W = $clog2(ARM_STEPS + 1);
  localparam int unsigned FILL_CYCLES = 3;
  localparam int unsigned MAX_AGE = 7;

  typedef struct packed {
    tick_num_t tick;
    net_time_t net_time;
    logic      net_valid;
  } net_hold_t;

  function automatic tick_num_t gray_value(tick_num_t code);
    tick_num_t value;
    for (int i = 0; i < TICK_CNT_W; i++) begin
      value[i] = ^(code >> i);
    end
    return value;
  endfunction

  // Tick count into clk_net
  tick_num_t tick_sync;
  tick_num_t tick_seen;

  wtb_sync #(
      .WIDTH      (TICK_CNT_W),
      .RESET_VALUE('0)
  ) u_tick_sync (
      .clk  (clk_net),
      .rst_n(rst_net_n),
      .d    (tick_gray),
      .q    (tick_sync)
  );

  assign tick_seen = gray_value(tick_sync);

  // Single steps of the count. A capture needs two earlier steps seen since the reset, which
  // puts the first flag toggle after a clk_net reset at least two clk_ref cycles behind the end
  // of the reset as clk_ref sees it, so the reset hold-off there never swallows a real sample.
  logic      [SYNC_STAGES-1:0] tick_fill_q;
  tick_num_t                   tick_last_q;
  logic                        last_valid_q;
  logic      [ STEP_CNT_W-1:0] steps_q;
  logic                        tick_step;
  logic                        armed;
  logic                        capture;

  assign tick_step = last_valid_q && (tick_seen == tick_last_q + 1'b1);
  assign armed     = steps_q == STEP_CNT_W'(ARM_STEPS);
  assign capture   = rst_net_n && armed && tick_step && (tick_seen[SNAP_TICKS_LOG2-1:0] == '0);

  always_ff @(posedge clk_net) begin
    if (!rst_net_n) begin
      tick_fill_q  <= '0;
      tick_last_q  <= '0;
      last_valid_q <= 1'b0;
      steps_q      <= '0;
    end else begin
      tick_fill_q  <= {tick_fill_q[SYNC_STAGES-2:0], 1'b1};
      tick_last_q  <= tick_seen;
      last_valid_q <= tick_fill_q[SYNC_STAGES-1];
      if (tick_step && !armed) begin
        steps_q <= steps_q + 1'b1;
      end
    end
  end

  // Holding register and flag. The register holds data only and is written at captures,
  // which are 16 ticks apart, so it is stable long before and after every clk_ref read.
  net_hold_t hold_q;
  logic      flag_q;

  always_ff @(posedge clk_net) begin
    if (capture) begin
      hold_q.tick          <= tick_seen;
      hold_q.net_time.sec  <= net_sec;
      hold_q.net_time.nsec <= net_nsec;
      hold_q.net_valid     <= net_valid;
    end
  end

  always_ff @(posedge clk_net) begin
    if (!rst_net_n) begin
      flag_q <= 1'b0;
    end else if (capture) begin
      flag_q <= !flag_q;
    end
  end

  // Activity code
  logic [NET_ACT_W-1:0] act_count_q;
  logic [NET_ACT_W-1:0] act_gray_q;

  always_ff @(posedge clk_net) begin
    if (!rst_net_n) begin
      act_count_q <= '0;
      act_gray_q  <= '0;
    end else begin
      act_count_q <= act_count_q + 1'b1;
      act_gray_q  <= act_count_q ^ (act_count_q >> 1);
    end
  end

  // Flag and levels into clk_ref. The pin shows a reset even while clk_net is stopped, and the
  // reset level of the clk_net side lasts until its flops have really left reset.
  logic flag_sync;
  logic pin_in_reset;
  logic side_in_reset;
  logic valid_sync;
  logic in_reset;
  logic in_reset_q;

  wtb_sync #(
      .WIDTH      (4),
      .RESET_VALUE('0)
  ) u_level_sync (
      .clk  (clk_ref),
      .rst_n(rst_ref_n),
      .d    ({flag_q, net_valid, !rst_net_n, !rst_net_pin_n}),
      .q    ({flag_sync, valid_sync, side_in_reset, pin_in_reset})
  );

  assign in_reset = pin_in_reset || side_in_reset;

  // Activity code into clk_ref
  logic [NET_ACT_W-1:0] act_sync;
  logic                 act_stable;

  wtb_code_sync #(
      .WIDTH      (NET_ACT_W),
      .RESET_VALUE('0)
  ) u_act_sync (
      .clk   (clk_ref),
      .rst_n (rst_ref_n),
      .d     (act_gray_q),
      .q     (act_sync),
      .stable(act_stable)
  );

  // Sample acceptance. A flag change is taken as a sample only after the refill that follows
  // a clk_ref reset and not while clk_net is in reset or in the cycle after, because a reset
  // of clk_net clears the flag and that change reaches us no later than the end of its reset.
  // The captured tick must also be 1 to MAX_AGE ticks old and differ from the last one shown,
  // which drops a register left over from before a reset that clk_ref missed while stalled.
  logic      [FILL_CYCLES-1:0] fill_q;
  logic                        flag_seen_q;
  logic                        shown_q;
  logic                        hold_off;
  logic                        flag_changed;
  tick_num_t                   sample_age;
  logic                        sample_fresh;
  logic                        sample_take;
  logic                        sample_valid_q;
  net_hold_t                   sample_q;

  assign hold_off = !fill_q[FILL_CYCLES-1] || in_reset || in_reset_q;
  assign flag_changed = flag_sync != flag_seen_q;
  assign sample_age = gray_value(tick_gray) - hold_q.tick;
  assign sample_fresh = (sample_age - 1'b1) < TICK_CNT_W'(MAX_AGE)
      && !(shown_q && hold_q.tick == sample_q.tick);
  assign sample_take = flag_changed && !hold_off && sample_fresh;

  always_ff @(posedge clk_ref) begin
    if (!rst_ref_n) begin
      fill_q      <= '0;
      flag_seen_q <= 1'b0;
      in_reset_q  <= 1'b1;
    end else begin
      fill_q      <= {fill_q[FILL_CYCLES-2:0], 1'b1};
      flag_seen_q <= flag_sync;
      in_reset_q  <= in_reset;
    end
  end

  always_ff @(posedge clk_ref) begin
    if (!rst_ref_n) begin
      sample_valid_q <= 1'b0;
      shown_q        <= 1'b0;
      sample_q       <= '0;
    end else begin
      sample_valid_q <= sample_take;
      if (sample_take) begin
        shown_q  <= 1'b1;
        sample_q <= hold_q;
      end
    end
  end

  // Outputs
  assign net_out.sample_valid     = sample_valid_q;
  assign net_out.sample_tick      = sample_q.tick;
  assign net_out.sample_time      = sample_q.net_time;
  assign net_out.sample_net_valid = sample_q.net_valid;
  assign net_out.net_valid        = valid_sync;
  assign net_out.lost             = fill_q[FILL_CYCLES-1] && act_stable;
  assign net_out.in_reset         = in_reset;

  logic unused_act;

  assign unused_act = ^act_sync;

endmodule

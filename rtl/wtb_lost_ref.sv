// Lost clk_ref check in clk_sys
// We count sys cycles since the last observed tick. When the count reaches the programmed limit
// clk_ref is stalled, and the sticky lost flag stays set until software clears it. A ref-only
// reset holds the count at zero, so it is never taken for a lost clock.
module wtb_lost_ref
  import wtb_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
           wtb_cfg_if.dst   cfg,
           wtb_tick_if.sink tick,
    input  logic            clear,
    output logic            lost_ref,
    output logic            ref_stalled
);

  // The first tick after a ref reset comes through the ref reset synchronizer and the
  // bridge, some 25 sys cycles after clk_sys sees the pin rise, so until that tick a
  // longer limit applies. A crystal that never starts is still flagged.
  localparam int unsigned IDLE_W = 7;
  localparam logic [IDLE_W-1:0] STARTUP_LIMIT = IDLE_W'(96);

  // Limit, kept inside its legal range
  logic [IDLE_W-1:0] limit;
  logic              startup_q;

  always_comb begin
    if (startup_q) begin
      limit = STARTUP_LIMIT;
    end else if (cfg.active.lost_ref_limit < LOST_REF_LIMIT_MIN) begin
      limit = IDLE_W'(LOST_REF_LIMIT_MIN);
    end else if (cfg.active.lost_ref_limit > LOST_REF_LIMIT_MAX) begin
      limit = IDLE_W'(LOST_REF_LIMIT_MAX);
    end else begin
      limit = IDLE_W'(cfg.active.lost_ref_limit);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      startup_q <= 1'b1;
    end else if (tick.ref_in_reset) begin
      startup_q <= 1'b1;
    end else if (tick.tick) begin
      startup_q <= 1'b0;
    end
  end

  // Idle count since the last tick
  logic [IDLE_W-1:0] idle_q;
  logic              stalled_q;
  logic              lost_q;
  logic              stall;

  assign stall = !tick.tick && !tick.ref_in_reset && ((IDLE_W + 1)'(idle_q) + 1'b1 >= (IDLE_W + 1)'(limit));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_q    <= '0;
      stalled_q <= 1'b0;
      lost_q    <= 1'b0;
    end else begin
      if (tick.tick || tick.ref_in_reset) begin
        idle_q <= '0;
      end else if (idle_q != STARTUP_LIMIT) begin
        idle_q <= idle_q + IDLE_W'(1);
      end

      stalled_q <= stall;

      // Set wins, so a clear while clk_ref is still stalled does not drop the flag
      if (stall) begin
        lost_q <= 1'b1;
      end else if (clear) begin
        lost_q <= 1'b0;
      end
    end
  end

  assign lost_ref    = lost_q;
  assign ref_stalled = stalled_q;

endmodule

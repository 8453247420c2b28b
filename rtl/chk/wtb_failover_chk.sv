// Assertions of the failover multiplexer
module wtb_failover_chk
  import wtb_pkg::*;
#(
    localparam int unsigned STEP_W = 32
) (
    input logic                      clk,
    input logic                      rst_n,
    input time_t                     tb_time,
    input logic                      out_valid,
    input logic                      tb_valid,
    input tb_status_t                tb_status,
    input logic         [       1:0] select,
    input logic                      fail_now,
    input logic                      in_primary,
    input logic                      distrusted,
    input time_t                     int_time,
    input logic                      int_loaded,
    input logic                      int_load,
    input logic                      tick,
    input tick_bundle_t              bundle,
    input logic                      hold_corr_new,
    input logic                      corr_pending,
    input logic signed  [      31:0] corr_pending_value,
    input logic                      corr_apply,
    input logic signed  [      31:0] corr,
    input logic         [      31:0] latency,
    input logic         [       1:0] quiet,
    input logic         [ SEG_W-1:0] offset_high,
    input logic         [ SEG_W-1:0] offset_low,
    input logic         [STEP_W-1:0] step
);

  localparam int unsigned FAILOVER_LIMIT = 32;
  localparam int unsigned QUIET_FULL = 3;

  typedef logic signed [2*SEG_W-1:0] offset_wide_t;

  function automatic offset_wide_t magnitude(offset_wide_t value);
    return value < 0 ? -value : value;
  endfunction

  // Output never decreases, valid or not
  a_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> tb_time >= $past(tb_time))
  else $error("ASSERTION FAILED: tb_time decreased");

  // No new value from an invalid source
  a_hold_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !out_valid |-> tb_time == $past(
      tb_time
  ))
  else $error("ASSERTION FAILED: tb_time moved while the source was invalid");

  // Exactly one source selected
  a_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(select))
  else $error("ASSERTION FAILED: select is not one-hot");

  // Never onto a distrusted secondary
  a_distrusted_kept_off :
  assert property (@(posedge clk) disable iff (!rst_n) distrusted && select[0] |=> select[0])
  else $error("ASSERTION FAILED: select moved to a distrusted secondary");

  a_both_bad_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) tb_status.both_bad |-> !tb_valid)
  else $error("ASSERTION FAILED: tb_valid high with both sources distrusted");

  // Failover reaches the output within 32 cycles of the request, counted from the cycle
  // in which the secondary is trusted
  logic [7:0] pending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (tb_status.on_secondary || (distrusted && in_primary)) begin
      pending_q <= '0;
    end else if ((fail_now && in_primary) || (pending_q != '0)) begin
      pending_q <= pending_q + 1'b1;
    end
  end

  a_failover_latency :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q <= 8'(FAILOVER_LIMIT))
  else $error("ASSERTION FAILED: failover took more than 32 cycles");

  // Interpolator never passes the uncorrected next tick plus the latency. In a tick cycle
  // the value still belongs to the previous tick, so the check skips it. After XC_LATENCY
  // is lowered the clamp can drop below the value reached. The value of the cycle that
  // lowers it is still from the old latency, and from the next cycle the value must hold
  // until the clamp passes it again. A distrusted secondary is rebased onto the output at
  // every pair and can drop below the value reached, so the check also lets that pass while
  // the output is on the primary and the bundle, or the one before it, is distrusted.
  // A tick that does not load leaves the value at the clamp of the last load, so every
  // holdover correction flagged since that load counts in the clamp until the next load. The
  // sum is kept wide here, so the clamp model never saturates.
  localparam int unsigned CORR_SUM_W = 40;

  typedef logic signed [CORR_SUM_W-1:0] corr_sum_t;

  localparam corr_sum_t CORR_MAX = corr_sum_t'(32'sh7fff_ffff);
  localparam corr_sum_t CORR_MIN = corr_sum_t'(32'sh8000_0000);

  function automatic logic signed [31:0] saturate32(corr_sum_t value);
    if (value > CORR_MAX) return 32'sh7fff_ffff;
    if (value < CORR_MIN) return 32'sh8000_0000;
    return 32'(value);
  endfunction

  time_t     clamp;
  logic      lowered_q;
  logic      bundle_distrusted_q;
  logic      tick_distrusted_q;
  logic      following;
  logic      corr_kept_q;
  corr_sum_t corr_kept_sum_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_kept_q     <= 1'b0;
      corr_kept_sum_q <= '0;
    end else if (tick && !bundle.valid) begin
      corr_kept_q     <= 1'b0;
      corr_kept_sum_q <= '0;
    end else if (int_load) begin
      corr_kept_q     <= hold_corr_new;
      corr_kept_sum_q <= hold_corr_new ? corr_sum_t'(bundle.hold_corr) : '0;
    end else if (tick && hold_corr_new) begin
      corr_kept_q     <= 1'b1;
      corr_kept_sum_q <= corr_kept_sum_q + corr_sum_t'(bundle.hold_corr);
    end
  end

  assign clamp = bundle.sec_next + (time_t'(latency) << (FRAC_W - OFFSET_FRAC_W)) -
      (time_t'(corr_kept_sum_q) << (FRAC_W - OFFSET_FRAC_W));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lowered_q <= 1'b0;
    end else if (latency < $past(latency)) begin
      lowered_q <= 1'b1;
    end else if (int_loaded && bundle.valid && !tick && (int_time <= clamp)) begin
      lowered_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bundle_distrusted_q <= 1'b0;
      tick_distrusted_q   <= 1'b0;
    end else begin
      bundle_distrusted_q <= bundle.sec_distrusted;
      if (tick) begin
        tick_distrusted_q <= bundle_distrusted_q;
      end
    end
  end

  assign following = select[0] && (bundle.sec_distrusted || tick_distrusted_q);

  a_interp_clamp :
  assert property (@(posedge clk) disable iff (!rst_n) int_loaded && bundle.valid && !tick |->
      (int_time <= clamp) || (latency < $past(
      latency
  )) || (lowered_q && (int_time == $past(
      int_time
  ))) || following)
  else
    $error(
        "ASSERTION FAILED: interpolator passed its clamp (value %h, clamp %h)",
        $sampled(
            int_time
        ),
        $sampled(
            clamp
        )
    );

  // A waiting correction leaves only with a load, or with a tick without a valid secondary.
  // Until then it changes only by a correction added to it.
  a_corr_kept :
  assert property (@(posedge clk) disable iff (!rst_n) corr_pending && !int_load &&
      !(tick && !bundle.valid) |=> corr_pending)
  else $error("ASSERTION FAILED: holdover correction dropped without a load");

  a_corr_value_kept :
  assert property (@(posedge clk) disable iff (!rst_n) corr_pending && !int_load &&
      !tick |=> $stable(corr_pending_value))
  else $error("ASSERTION FAILED: waiting holdover correction changed between ticks");

  // The load takes up exactly the corrections flagged since the last load, saturated
  a_corr_taken :
  assert property (@(posedge clk) disable iff (!rst_n) int_load |=>
      corr_apply == $past(corr_kept_q) &&
      (!corr_apply || corr == saturate32($past(corr_kept_sum_q))))
  else
    $error(
        "ASSERTION FAILED: load took up correction %0d (apply %b), flagged %0d (%b)",
        $sampled(corr), $sampled(corr_apply), $past(corr_kept_sum_q), $past(corr_kept_q)
    );

  a_corr_apply_load :
  assert property (@(posedge clk) disable iff (!rst_n) corr_apply |-> $past(int_load))
  else $error("ASSERTION FAILED: holdover correction taken up without a load");

  // Offset decays toward zero by at most one slew step per cycle
  offset_wide_t offset;

  assign offset = {offset_high, offset_low};

  a_decay_bound :
  assert property (@(posedge clk) disable iff (!rst_n) quiet == 2'(QUIET_FULL) && $past(
      quiet
  ) == 2'(QUIET_FULL) |-> (magnitude(
      offset
  ) <= magnitude(
      $past(offset)
  )) && (magnitude(
      $past(offset)
  ) - magnitude(
      offset
  ) <= offset_wide_t'($past(
      step
  ))))
  else $error("ASSERTION FAILED: offset decay out of bound");

endmodule

bind wtb_failover wtb_failover_chk u_failover_chk (
    .clk        (clk_sys),
    .rst_n      (rst_n),
    .tb_time    (tb_time),
    .out_valid  (u_out.out_valid),
    .tb_valid   (tb_valid),
    .tb_status  (tb_status),
    .select     (u_ctrl.state.select),
    .fail_now   (u_ctrl.fail_now),
    .in_primary (u_ctrl.state.mode == 3'd0),
    .distrusted (u_ctrl.distrusted),
    .int_time   (int_time),
    .int_loaded (int_loaded),
    .int_load   (u_interp.load),
    .tick       (tick_in.tick),
    .bundle     (tick_in.bundle),
    .hold_corr_new(tick_in.hold_corr_new),
    .corr_pending(u_interp.corr_pending_q),
    .corr_pending_value(u_interp.corr_pending_value_q),
    .corr_apply (int_corr_apply),
    .corr       (int_corr),
    .latency    (cfg.active.xc_latency),
    .quiet      (u_out.quiet_q),
    .offset_high(u_out.high_q),
    .offset_low (u_out.low_d_q),
    .step       (u_out.step_q)
);

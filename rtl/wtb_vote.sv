// 2-of-3 vote on the episodes of the primary-reference checks
// Each episode of the fast, slow and phase checks and of the cross-check band is blamed on the
// primary or on the reference. A detector episode is decided from the network values of the same
// slot in the cycle its level rises, so the gated fault rises with the level. A band episode is
// decided at its rise when the last evaluation already points at one side, and otherwise at the
// next evaluation or at its fall. A reference blame moves to the primary at an evaluation that
// finds a PN check confirmed and larger than its NR value with the NR check of that kind clear,
// and a primary blame never moves.
module wtb_vote
  import wtb_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
           wtb_cfg_if.dst       cfg,
    input  logic                set_reload,
    // clk_sys copy of the state, stable while set_reload is high
    input  net_state_e          net_state_kept,
           wtb_net_if.sink      net,
           wtb_vote_if.vote     check,
    // primary-reference checks
    input  logic                det_fast,
    input  logic                det_slow,
    input  logic                det_phase,
    input  logic                xc_band,
    input  logic                excursion_tgl_in,
    // faults 3 to 6 as the fault unit sees them, and faults 26 to 28
    output logic                fault_fast,
    output logic                fault_slow,
    output logic                fault_phase,
    output logic                fault_band,
    output logic                ref_outlier,
    output logic                net_outlier,
    output logic                net_lost,
    // failover controller and bundle
    output logic                sec_distrusted,
    output logic                pri_blamed,
    output logic                excursion_tgl_out,
    output logic                vote_valid,
    output net_state_e          net_state,
           wtb_ref_stat_if.vote stat
);

  localparam cfg_t RESET_SET = cfg_reset();
  localparam int unsigned COUNT_W = WIN_LOG2_MAX - WIN_LOG2_MIN + 2;
  localparam int unsigned SUM_W = $clog2(EPISODE_KINDS + 1);
  // Noise floor of the band evidence: one clk_net period at 100 MHz, one clk_sys period of
  // count quantization and rounding
  localparam logic [NET_DEV_W:0] BAND_NOISE = (NET_DEV_W + 1)'(14);
  // Floor of the common rate change, above which the series that moved more is taken
  localparam logic [NET_DEV_W+1:0] BAND_COMMON = (NET_DEV_W + 2)'(16);

  typedef logic [VOTE_CNT_W-1:0] count_t;

  function automatic logic [NET_DEV_W-1:0] magnitude(logic [NET_DEV_W-1:0] value);
    return value[NET_DEV_W-1] ? -value : value;
  endfunction

  function automatic logic [WIN_W-1:0] window_bounded(logic [WIN_W-1:0] win_log2);
    if (win_log2 < WIN_W'(WIN_LOG2_MIN)) return WIN_W'(WIN_LOG2_MIN);
    if (win_log2 > WIN_W'(WIN_LOG2_MAX)) return WIN_W'(WIN_LOG2_MAX);
    return win_log2;
  endfunction

  function automatic count_t count_up(count_t count, logic [SUM_W-1:0] step);
    logic [VOTE_CNT_W:0] sum;
    sum = {1'b0, count} + (VOTE_CNT_W + 1)'(step);
    return sum[VOTE_CNT_W] ? '1 : sum[VOTE_CNT_W-1:0];
  endfunction

  // Slow OFF threshold and windows of the slot being judged. A load at a slot boundary
  // applies from the evaluation after the one of that boundary, as in the detector, so the
  // set before the load is kept until that evaluation has passed.
  logic [NET_THR_W-1:0] slow_off_now_q;
  logic [    WIN_W-1:0] slow_win_now_q;
  logic [    WIN_W-1:0] fast_win_now_q;
  logic [NET_THR_W-1:0] slow_off_old_q;
  logic [    WIN_W-1:0] slow_win_old_q;
  logic [    WIN_W-1:0] fast_win_old_q;
  logic                 load_pending_q;
  logic [NET_THR_W-1:0] slow_off_q;
  logic [    WIN_W-1:0] slow_win_q;
  logic [    WIN_W-1:0] fast_win_q;
  logic [    WIN_W-1:0] slow_win_bounded;
  logic [    WIN_W-1:0] fast_win_bounded;
  logic [  COUNT_W-1:0] slow_slots;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slow_off_now_q <= RESET_SET.net_slow_off;
      slow_win_now_q <= RESET_SET.det_slow_win;
      fast_win_now_q <= RESET_SET.det_fast_win;
      slow_off_old_q <= RESET_SET.net_slow_off;
      slow_win_old_q <= RESET_SET.det_slow_win;
      fast_win_old_q <= RESET_SET.det_fast_win;
      load_pending_q <= 1'b0;
    end else begin
      slow_off_now_q <= cfg.active.net_slow_off;
      slow_win_now_q <= cfg.active.det_slow_win;
      fast_win_now_q <= cfg.active.det_fast_win;
      if (cfg.load) begin
        slow_off_old_q <= slow_off_now_q;
        slow_win_old_q <= slow_win_now_q;
        fast_win_old_q <= fast_win_now_q;
        load_pending_q <= 1'b1;
      end else if (check.eval) begin
        load_pending_q <= 1'b0;
      end
    end
  end

  assign slow_off_q = load_pending_q ? slow_off_old_q : slow_off_now_q;
  assign slow_win_q = load_pending_q ? slow_win_old_q : slow_win_now_q;
  assign fast_win_q = load_pending_q ? fast_win_old_q : fast_win_now_q;
  assign slow_win_bounded = window_bounded(slow_win_q);
  assign fast_win_bounded = window_bounded(fast_win_q);

  assign slow_slots = COUNT_W'(1) << (slow_win_bounded - WIN_W'(WIN_LOG2_MIN));

  // A detector episode only needs NR to be the larger deviation, because at a slow
  // confirmation NR can still sit below its OFF threshold while the in-tolerance offset of the
  // two healthy clocks fills part of the window.
  logic [NET_KINDS-1:0] nr_larger;

  always_comb begin
    for (int unsigned k = 0; k < NET_KINDS; k++) begin
      nr_larger[k] = magnitude(check.nr_val[k]) > magnitude(check.pn_val[k]);
    end
  end

  // Band evidence per series: the rate change against the long-term rate, the phase and the
  // slow value. The rate change is one bit wider, because two window sums can reach 2^30 each,
  // and its floor adds the noise share of the scaled slow value.
  logic [    WIN_W-1:0]                rate_shift;
  logic [  NET_DEV_W:0]                rate_floor;
  logic [          1:0][NET_DEV_W-1:0] fast_of;
  logic [          1:0][NET_DEV_W-1:0] slow_of;
  logic [          1:0][NET_DEV_W-1:0] phase_of;
  logic [          1:0][  NET_DEV_W:0] rate_change;
  logic [          1:0][  NET_DEV_W:0] rate_size;
  logic [          1:0]                rate_over;
  logic [          1:0]                rate_more;
  logic [NET_DEV_W+1:0]                common;
  logic [NET_DEV_W+1:0]                common_size;
  logic [NET_DEV_W+1:0]                common_floor;
  logic                                common_over;
  logic [          1:0]                phase_over;
  logic [          1:0]                slow_over;
  logic [          1:0]                deviates;
  logic                                nr_deviates;
  logic                                pn_deviates;

  assign rate_shift = (slow_win_bounded > fast_win_bounded) ?
      slow_win_bounded - fast_win_bounded : '0;
  assign rate_floor = BAND_NOISE + (BAND_NOISE >> rate_shift);
  assign common_floor = BAND_COMMON + (BAND_COMMON >> rate_shift);
  assign fast_of = {check.pn_val[KIND_FAST], check.nr_val[KIND_FAST]};
  assign slow_of = {check.pn_val[KIND_SLOW], check.nr_val[KIND_SLOW]};
  assign phase_of = {check.pn_val[KIND_PHASE], check.nr_val[KIND_PHASE]};

  for (genvar series = 0; series < 2; series++) begin : g_evidence
    logic signed [NET_DEV_W:0] slow_scaled;

    assign slow_scaled = $signed({slow_of[series][NET_DEV_W-1], slow_of[series]}) >>> rate_shift;
    assign rate_change[series] = {fast_of[series][NET_DEV_W-1], fast_of[series]} - slow_scaled;
    assign rate_size[series] = rate_change[series][NET_DEV_W] ? -rate_change[series] :
        rate_change[series];
    assign rate_over[series] = rate_size[series] > rate_floor;
    assign phase_over[series] = {1'b0, magnitude(phase_of[series])} > BAND_NOISE;
    assign slow_over[series] = magnitude(slow_of[series]) > NET_DEV_W'(slow_off_q);
    assign deviates[series] = rate_over[series] || (common_over && rate_more[series]) ||
        phase_over[series] || slow_over[series];
  end

  // The clk_net sample noise enters NR and PN with opposite signs, so their sum is free of it
  // and gives the rate change of clk_sys against clk_ref. Above its floor the series that moved
  // more is the one that carries it.
  assign common = {rate_change[0][NET_DEV_W], rate_change[0]} +
      {rate_change[1][NET_DEV_W], rate_change[1]};
  assign common_size = common[NET_DEV_W+1] ? -common : common;
  assign common_over = common_size > common_floor;
  assign rate_more[0] = rate_size[0] > rate_size[1];
  assign rate_more[1] = rate_size[1] > rate_size[0];

  assign nr_deviates = deviates[0];
  assign pn_deviates = deviates[1];

  // Admission
  net_state_e                 state;
  logic                       admitted;
  logic       [NET_KINDS-1:0] det_level;
  logic                       net_blame;

  assign det_level = {det_phase, det_slow, det_fast};

  wtb_vote_admit #(
      .COUNT_W(COUNT_W)
  ) u_admit (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .set_reload      (set_reload),
      .net_state_kept  (net_state_kept),
      .net_valid       (net.net_valid),
      .clk_net_lost    (net.lost),
      .clk_net_in_reset(net.in_reset),
      .eval            (check.eval),
      .slot_counted    (check.slot_counted),
      .sample_missing  (check.sample_missing),
      .over_on         (|{check.nr_over_on, check.pn_over_on}),
      .outlier         (|(check.nr_conf & check.pn_conf & ~det_level)),
      .window_slots    (slow_slots),
      .state           (state),
      .restart         (check.restart),
      .lost            (net_lost),
      .net_blame       (net_blame),
      .vote_valid      (vote_valid)
  );

  assign admitted = state == NET_ADMITTED;
  assign check.state = state;

  // Evidence against the primary. PN involves no clk_ref, so a reference fault and the drain of
  // its NR windows never confirm a PN check. A network fault confirms NR and PN of the same kind
  // together, so a kind with its NR check confirmed gives no evidence.
  logic [NET_KINDS-1:0] pn_larger;
  logic                 blame_move;

  always_comb begin
    for (int unsigned k = 0; k < NET_KINDS; k++) begin
      pn_larger[k] = magnitude(check.pn_val[k]) > magnitude(check.nr_val[k]);
    end
  end

  assign blame_move = check.eval && admitted && |(check.pn_conf & ~check.nr_conf & pn_larger);

  // Detector episodes, decided on the rise
  logic [NET_KINDS-1:0] det_prev_q;
  logic [NET_KINDS-1:0] det_ref_q;
  logic [NET_KINDS-1:0] det_rise;
  logic [NET_KINDS-1:0] det_ref;
  logic [NET_KINDS-1:0] det_moved;
  logic [NET_KINDS-1:0] det_gated;
  logic [NET_KINDS-1:0] det_ref_open;

  assign det_rise = det_level & ~det_prev_q;
  assign det_ref = ((det_rise & (admitted ? nr_larger : '0)) | (~det_rise & det_ref_q)) &
      ~{NET_KINDS{blame_move}};
  assign det_moved = det_level & det_ref_q & {NET_KINDS{blame_move}};
  assign det_gated = det_level & ~det_ref;
  assign det_ref_open = det_level & det_ref;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      det_prev_q <= '0;
      det_ref_q  <= '0;
    end else begin
      det_prev_q <= det_level;
      det_ref_q  <= det_ref_open;
    end
  end

  // Band episode. The fall of a pending episode is its decision cycle, so the episode stays
  // open for that cycle and its fault is raised there for one cycle.
  logic band_prev_q;
  logic band_pending_q;
  logic band_ref_q;
  logic band_rise;
  logic band_open;
  logic band_pending;
  logic band_ref;
  logic band_decide;
  logic band_kept;
  logic band_moved;
  logic band_gated;
  logic band_ref_open;

  assign band_rise = xc_band && !band_prev_q;
  assign band_open = xc_band || band_pending_q;

  always_comb begin
    band_pending = band_pending_q;
    band_ref     = band_ref_q;
    band_decide  = 1'b0;
    if (band_rise) begin
      band_ref = 1'b0;
      if (!admitted) begin
        band_decide = 1'b1;
      end else if (nr_deviates != pn_deviates) begin
        band_ref    = nr_deviates;
        band_decide = 1'b1;
      end else begin
        band_pending = 1'b1;
      end
    end else if (band_pending_q) begin
      if (!admitted) begin
        band_pending = 1'b0;
        band_decide  = 1'b1;
      end else if (check.eval || !xc_band) begin
        band_pending = 1'b0;
        band_ref     = nr_deviates && !pn_deviates;
        band_decide  = 1'b1;
      end
    end
  end

  assign band_kept = band_ref && !blame_move;
  assign band_moved = band_open && band_ref_q && blame_move;
  assign band_gated = band_open && !band_pending && !band_kept;
  assign band_ref_open = band_open && !band_pending && band_kept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      band_prev_q    <= 1'b0;
      band_pending_q <= 1'b0;
      band_ref_q     <= 1'b0;
    end else begin
      band_prev_q    <= xc_band;
      band_pending_q <= band_pending;
      band_ref_q     <= band_ref_open && xc_band;
    end
  end

  // Outputs
  logic [EPISODE_KINDS-1:0] gated;
  logic [EPISODE_KINDS-1:0] ref_open;

  assign gated = {band_gated, det_gated};
  assign ref_open = {band_ref_open, det_ref_open};

  assign fault_fast = gated[KIND_FAST];
  assign fault_slow = gated[KIND_SLOW];
  assign fault_phase = gated[KIND_PHASE];
  assign fault_band = gated[KIND_BAND];
  assign ref_outlier = |ref_open;
  assign net_outlier = state == NET_EXCLUDED;
  assign sec_distrusted = ref_outlier;
  assign pri_blamed = |gated;
  assign net_state = state;

  // Band excursions during distrust are dropped, not delayed
  logic excursion_seen_q;
  logic excursion_out_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      excursion_seen_q <= 1'b0;
      excursion_out_q  <= 1'b0;
    end else begin
      excursion_seen_q <= excursion_tgl_in;
      if ((excursion_tgl_in != excursion_seen_q) && !sec_distrusted) begin
        excursion_out_q <= !excursion_out_q;
      end
    end
  end

  assign excursion_tgl_out = excursion_out_q;

  // Counts. A moved blame counts as a primary blame as well.
  logic   [EPISODE_KINDS-1:0] decided;
  logic   [EPISODE_KINDS-1:0] decided_ref;
  logic   [EPISODE_KINDS-1:0] moved;
  logic   [        SUM_W-1:0] pri_decisions;
  logic   [        SUM_W-1:0] ref_decisions;
  logic                       lost_prev_q;
  count_t                     pri_count_q;
  count_t                     ref_count_q;
  count_t                     blame_count_q;
  count_t                     lost_count_q;

  assign decided = {band_decide, det_rise};
  assign decided_ref = decided & {band_kept, det_ref};
  assign moved = {band_moved, det_moved};

  always_comb begin
    pri_decisions = '0;
    ref_decisions = '0;
    for (int unsigned k = 0; k < EPISODE_KINDS; k++) begin
      pri_decisions += SUM_W'((decided[k] && !decided_ref[k]) || moved[k]);
      ref_decisions += SUM_W'(decided_ref[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_prev_q   <= 1'b0;
      pri_count_q   <= '0;
      ref_count_q   <= '0;
      blame_count_q <= '0;
      lost_count_q  <= '0;
    end else begin
      lost_prev_q   <= net_lost;
      pri_count_q   <= count_up(pri_count_q, pri_decisions);
      ref_count_q   <= count_up(ref_count_q, ref_decisions);
      blame_count_q <= count_up(blame_count_q, SUM_W'(net_blame));
      lost_count_q  <= count_up(lost_count_q, SUM_W'(net_lost && !lost_prev_q));
    end
  end

  // Status words
  assign stat.net_status = {
    10'd0,
    check.pn_conf,
    check.nr_conf,
    ref_open,
    xc_band,
    det_level,
    net_lost,
    band_pending_q,
    sec_distrusted,
    net.in_reset,
    net.lost,
    net.net_valid,
    state
  };
  assign stat.vote_blames = {ref_count_q, pri_count_q};
  assign stat.vote_net = {lost_count_q, blame_count_q};

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{net.sample_valid, net.sample_tick, net.sample_time,
                           net.sample_net_valid};

endmodule

// Assertions of the vote
module wtb_vote_chk
  import wtb_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          eval,
    input logic       [    NET_KINDS-1:0][NET_DEV_W-1:0] nr_val,
    input logic       [    NET_KINDS-1:0][NET_DEV_W-1:0] pn_val,
    input logic       [    NET_KINDS-1:0]                nr_conf,
    input logic       [    NET_KINDS-1:0]                pn_conf,
    input logic       [    NET_KINDS-1:0]                det_level,
    input logic                                          xc_band,
    input logic                                          band_pending,
    input logic       [EPISODE_KINDS-1:0]                gated,
    input logic       [EPISODE_KINDS-1:0]                ref_open,
    input logic                                          sec_distrusted,
    input logic                                          net_outlier,
    input net_state_e                                    state
);

  localparam int unsigned BAND_DECISION_CYCLES = (1 << SLOT_TICKS_LOG2) + 16;

  logic [EPISODE_KINDS-1:0] level;
  logic [EPISODE_KINDS-1:0] level_q;
  logic [EPISODE_KINDS-1:0] open;
  logic [EPISODE_KINDS-1:0] open_q;
  logic [EPISODE_KINDS-1:0] start;
  logic [EPISODE_KINDS-1:0] seen_pri_q;
  logic [EPISODE_KINDS-1:0] seen_ref_q;
  logic [EPISODE_KINDS-1:0] seen_pri;
  logic [EPISODE_KINDS-1:0] seen_ref;
  logic [EPISODE_KINDS-1:0] ended;

  // Confirmed evidence against the primary at an evaluation in admitted
  function automatic longint size(logic [NET_DEV_W-1:0] value);
    longint wide;
    wide = longint'($signed(value));
    return (wide < 0) ? -wide : wide;
  endfunction

  logic move;

  always_comb begin
    move = 1'b0;
    for (int k = 0; k < NET_KINDS; k++) begin
      move |= pn_conf[k] && !nr_conf[k] && (size(pn_val[k]) > size(nr_val[k]));
    end
    move &= eval && (state == NET_ADMITTED);
  end

  // A band episode that falls while pending stays open for that cycle, its decision cycle
  assign level = {xc_band, det_level};
  assign open = level | {band_pending, {NET_KINDS{1'b0}}};
  assign start = level & ~level_q;
  assign ended = open_q & (~open | start);

  // Faults raised by each episode so far
  assign seen_pri = gated | (seen_pri_q & ~start);
  assign seen_ref = ref_open | (seen_ref_q & ~start);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_q    <= '0;
      open_q     <= '0;
      seen_pri_q <= '0;
      seen_ref_q <= '0;
    end else begin
      level_q    <= level;
      open_q     <= open;
      seen_pri_q <= open & seen_pri;
      seen_ref_q <= open & seen_ref;
    end
  end

  // Cycles for which the band decision has been pending
  logic [SLOT_TICKS_LOG2+1:0] pending_cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_cycles_q <= '0;
    end else if (!band_pending) begin
      pending_cycles_q <= '0;
    end else if (pending_cycles_q != '1) begin
      pending_cycles_q <= pending_cycles_q + 1'b1;
    end
  end

  for (genvar k = 0; k < EPISODE_KINDS; k++) begin : g_episode
    // A blame holds while the level stays high, except a reference blame that moves to the
    // primary on the evidence
    a_blame_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        level[k] && (gated[k] || ref_open[k]) |=> !level[k] ||
        ((gated[k] == $past(
        gated[k]
    )) && (ref_open[k] == $past(
        ref_open[k]
    ))) || ($past(
        ref_open[k]
    ) && gated[k] && move))
    else $error("ASSERTION FAILED: blame of episode %0d changed while open", k);

    a_move_evidence :
    assert property (@(posedge clk) disable iff (!rst_n)
        gated[k] && seen_ref_q[k] && !start[k] && !seen_pri_q[k] |-> move)
    else $error("ASSERTION FAILED: episode %0d moved to the primary without evidence", k);

    a_ref_before_pri :
    assert property (@(posedge clk) disable iff (!rst_n) !(ref_open[k] && seen_pri[k]))
    else $error("ASSERTION FAILED: episode %0d raised fault 26 after its own fault", k);

    a_episode_raised :
    assert property (@(posedge clk) disable iff (!rst_n)
        ended[k] |-> seen_pri_q[k] || seen_ref_q[k])
    else $error("ASSERTION FAILED: episode %0d ended without a fault", k);

    // Reference blame only from an admitted network source
    a_ref_admitted :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ref_open[k] ##1 ref_open[k] |-> state == NET_ADMITTED)
    else $error("ASSERTION FAILED: episode %0d blamed on the reference in state %0d", k, state);
  end

  for (genvar k = 0; k < NET_KINDS; k++) begin : g_detector
    a_gated_level :
    assert property (@(posedge clk) disable iff (!rst_n) gated[k] |-> det_level[k])
    else $error("ASSERTION FAILED: gated fault %0d without its detector level", k + 3);
  end

  // The band fault outlasts its level only in the decision cycle of a pending episode
  a_gated_band :
  assert property (@(posedge clk) disable iff (!rst_n) gated[KIND_BAND] |-> xc_band || band_pending)
  else $error("ASSERTION FAILED: gated band fault without the band level");

  // A band episode is decided within one slot and 16 cycles of its rise
  a_band_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      start[KIND_BAND] |-> ##[0:BAND_DECISION_CYCLES] (gated[KIND_BAND] || ref_open[KIND_BAND]))
  else $error("ASSERTION FAILED: band episode undecided one slot and 16 cycles after its rise");

  a_band_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_pending |-> pending_cycles_q < BAND_DECISION_CYCLES)
  else $error("ASSERTION FAILED: band decision pending for %0d cycles", pending_cycles_q);

  a_move_all :
  assert property (@(posedge clk) disable iff (!rst_n) move |-> ref_open == '0)
  else $error("ASSERTION FAILED: reference blame kept against the evidence");

  a_distrust :
  assert property (@(posedge clk) disable iff (!rst_n)
      sec_distrusted == |(open & seen_ref & ~seen_pri))
  else $error("ASSERTION FAILED: sec_distrusted differs from the reference-blamed episodes");

  a_excluded :
  assert property (@(posedge clk) disable iff (!rst_n) (state == NET_EXCLUDED) |-> net_outlier)
  else $error("ASSERTION FAILED: network excluded without fault 27");

endmodule

bind wtb_vote wtb_vote_chk u_vote_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .eval          (check.eval),
    .nr_val        (check.nr_val),
    .pn_val        (check.pn_val),
    .nr_conf       (check.nr_conf),
    .pn_conf       (check.pn_conf),
    .det_level     (det_level),
    .xc_band       (xc_band),
    .band_pending  (band_pending_q),
    .gated         (gated),
    .ref_open      (ref_open),
    .sec_distrusted(sec_distrusted),
    .net_outlier   (net_outlier),
    .state         (state)
);

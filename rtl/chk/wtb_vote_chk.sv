// Assertions of the vote
module wtb_vote_chk
  import wtb_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic       [    NET_KINDS-1:0] det_level,
    input logic                           xc_band,
    input logic                           band_pending,
    input logic       [EPISODE_KINDS-1:0] gated,
    input logic       [EPISODE_KINDS-1:0] ref_open,
    input logic                           sec_distrusted,
    input logic                           net_outlier,
    input net_state_e                     state
);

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

  // A band episode stays open for the cycle of a fall while pending, and ends undecided then
  assign level = {xc_band, det_level};
  assign open = level | {band_pending, {NET_KINDS{1'b0}}};
  assign start = level & ~level_q;
  assign ended = open_q & (~open | start);

  // Faults raised by each episode so far
  assign seen_pri = gated | (seen_pri_q & ~start);
  assign seen_ref = ref_open | (seen_ref_q & ~start);

  logic band_pending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      band_pending_q <= 1'b0;
    end else begin
      band_pending_q <= band_pending;
    end
  end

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

  for (genvar k = 0; k < EPISODE_KINDS; k++) begin : g_episode
    // One blame per episode, held while the level stays high
    a_blame_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        level[k] && (gated[k] || ref_open[k]) |=> !level[k] ||
        ((gated[k] == $past(
        gated[k]
    )) && (ref_open[k] == $past(
        ref_open[k]
    ))))
    else $error("ASSERTION FAILED: blame of episode %0d changed while open", k);

    a_one_fault :
    assert property (@(posedge clk) disable iff (!rst_n) !(seen_pri[k] && seen_ref[k]))
    else $error("ASSERTION FAILED: episode %0d raised its fault and fault 26", k);

    a_episode_raised :
    assert property (@(posedge clk) disable iff (!rst_n)
        ended[k] |-> seen_pri_q[k] || seen_ref_q[k] || ((k == KIND_BAND) && band_pending_q))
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

  // The band fault never outlasts its level
  a_gated_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      gated[KIND_BAND] |-> xc_band)
  else $error("ASSERTION FAILED: gated band fault without the band level");

  a_distrust :
  assert property (@(posedge clk) disable iff (!rst_n) sec_distrusted == |(level & seen_ref))
  else $error("ASSERTION FAILED: sec_distrusted differs from the reference-blamed episodes");

  a_excluded :
  assert property (@(posedge clk) disable iff (!rst_n) (state == NET_EXCLUDED) |-> net_outlier)
  else $error("ASSERTION FAILED: network excluded without fault 27");

endmodule

bind wtb_vote wtb_vote_chk u_vote_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .det_level     (det_level),
    .xc_band       (xc_band),
    .band_pending  (band_pending_q),
    .gated         (gated),
    .ref_open      (ref_open),
    .sec_distrusted(sec_distrusted),
    .net_outlier   (net_outlier),
    .state         (state)
);

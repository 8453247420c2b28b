// Proof harness of the vote: an episode's blame changes at most once while it lasts, from the
// reference to the primary and only on a confirmed PN check larger than its NR, with every input
// of the unit free
module wtb_vote_prop
  import wtb_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input cfg_t                                      cfg_active,
    input logic                                      cfg_load,
    input logic                                      set_reload,
    input net_state_e                                net_state_kept,
    input logic                                      net_valid,
    input logic                                      clk_net_lost,
    input logic                                      clk_net_in_reset,
    input logic                                      eval,
    input logic       [NET_KINDS-1:0][NET_DEV_W-1:0] nr_val,
    input logic       [NET_KINDS-1:0][NET_DEV_W-1:0] pn_val,
    input logic       [NET_KINDS-1:0]                nr_over_on,
    input logic       [NET_KINDS-1:0]                pn_over_on,
    input logic       [NET_KINDS-1:0]                nr_conf,
    input logic       [NET_KINDS-1:0]                pn_conf,
    input logic                                      slot_counted,
    input logic                                      sample_missing,
    input logic                                      det_fast,
    input logic                                      det_slow,
    input logic                                      det_phase,
    input logic                                      xc_band,
    input logic                                      excursion_tgl_in
);

  localparam int unsigned STATUS_REF_LSB = 12;

  wtb_cfg_if cfg ();
  wtb_net_if net ();
  wtb_vote_if check ();
  wtb_ref_stat_if stat ();

  assign cfg.active           = cfg_active;
  assign cfg.load             = cfg_load;
  assign net.sample_valid     = 1'b0;
  assign net.sample_tick      = '0;
  assign net.sample_time      = '0;
  assign net.sample_net_valid = 1'b0;
  assign net.net_valid        = net_valid;
  assign net.lost             = clk_net_lost;
  assign net.in_reset         = clk_net_in_reset;
  assign check.eval           = eval;
  assign check.nr_val         = nr_val;
  assign check.pn_val         = pn_val;
  assign check.nr_over_on     = nr_over_on;
  assign check.pn_over_on     = pn_over_on;
  assign check.nr_conf        = nr_conf;
  assign check.pn_conf        = pn_conf;
  assign check.slot_counted   = slot_counted;
  assign check.sample_missing = sample_missing;

  logic fault_fast;
  logic fault_slow;
  logic fault_phase;
  logic fault_band;
  logic ref_outlier;
  logic sec_distrusted;
  logic pri_blamed;
  net_state_e net_state;

  wtb_vote u_vote (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .set_reload       (set_reload),
      .net_state_kept   (net_state_kept),
      .net              (net),
      .check            (check),
      .det_fast         (det_fast),
      .det_slow         (det_slow),
      .det_phase        (det_phase),
      .xc_band          (xc_band),
      .excursion_tgl_in (excursion_tgl_in),
      .fault_fast       (fault_fast),
      .fault_slow       (fault_slow),
      .fault_phase      (fault_phase),
      .fault_band       (fault_band),
      .ref_outlier      (ref_outlier),
      .net_outlier      (),
      .net_lost         (),
      .sec_distrusted   (sec_distrusted),
      .pri_blamed       (pri_blamed),
      .excursion_tgl_out(),
      .vote_valid       (),
      .net_state        (net_state),
      .stat             (stat)
  );

  // The proof starts in reset
  logic started_q;

  wtb_prop_start u_start (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started_q)
  );

  // Per kind: the check's level, its own fault, and the reference blame of its episode as the
  // status word shows it
  logic [EPISODE_KINDS-1:0] level;
  logic [EPISODE_KINDS-1:0] own;
  logic [EPISODE_KINDS-1:0] blamed_ref;

  assign level      = {xc_band, det_phase, det_slow, det_fast};
  assign own        = {fault_band, fault_phase, fault_slow, fault_fast};
  assign blamed_ref = stat.net_status[STATUS_REF_LSB+:EPISODE_KINDS];

  // Episodes
  logic [EPISODE_KINDS-1:0] rise;
  logic [EPISODE_KINDS-1:0] fall;
  logic [EPISODE_KINDS-1:0] lasting;
  logic [EPISODE_KINDS-1:0] own_seen_q;
  logic [EPISODE_KINDS-1:0] ref_seen_q;
  logic                     band_eval_seen_q;
  logic                     move;

  wtb_prop_episodes u_episodes (
      .clk           (clk),
      .rst_n         (rst_n),
      .eval          (eval),
      .admitted      (net_state == NET_ADMITTED),
      .nr_val        (nr_val),
      .pn_val        (pn_val),
      .nr_conf       (nr_conf),
      .pn_conf       (pn_conf),
      .level         (level),
      .own           (own),
      .blamed_ref    (blamed_ref),
      .rise          (rise),
      .fall          (fall),
      .lasting       (lasting),
      .own_seen      (own_seen_q),
      .ref_seen      (ref_seen_q),
      .band_eval_seen(band_eval_seen_q),
      .move          (move)
  );

  // Properties, each one expression per clock and kind
  always_comb begin
    if (started_q && rst_n) begin
      for (int unsigned k = 0; k < EPISODE_KINDS; k++) begin
        // never both blames at once
        assert (!(own[k] && blamed_ref[k]));
        // a blame shows only while its episode lasts
        assert (!(own[k] || blamed_ref[k]) || lasting[k]);
        // a primary blame, once shown, never changes and never goes back to pending
        assert (!(blamed_ref[k] && own_seen_q[k]));
        assert (!(level[k] && own_seen_q[k]) || own[k]);
        // a reference blame stays or moves to the primary, and only on the evidence
        assert (!(level[k] && ref_seen_q[k]) || blamed_ref[k] || own[k]);
        assert (!(own[k] && ref_seen_q[k] && !own_seen_q[k]) || move);
        // an episode has shown one of them by the end of its last cycle, both only after a move
        assert (!fall[k] || own_seen_q[k] || ref_seen_q[k] || own[k] || blamed_ref[k]);
      end
      // a detector episode is decided in the cycle its level rises
      assert ((rise[KIND_PHASE:KIND_FAST] & ~(own[KIND_PHASE:KIND_FAST] |
          blamed_ref[KIND_PHASE:KIND_FAST])) == '0);
      // every reference blame moves on the evidence
      assert (!(move && |blamed_ref));
      // fault 26 and the levels to the failover controller follow the episodes
      assert (ref_outlier == |blamed_ref);
      assert (sec_distrusted == ref_outlier);
      assert (pri_blamed == |own);
      // a band episode is decided by the first evaluation after its rise, shown a cycle later
      assert (!(xc_band && band_eval_seen_q) || fault_band || blamed_ref[KIND_BAND]);
    end
  end

endmodule

// The rules of the proofs of the vote and of the network samples as concurrent assertions,
// bound into the units

// Vote
module wtb_vote_sva
  import wtb_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    eval,
    input logic                                    admitted,
    input logic [    NET_KINDS-1:0][NET_DEV_W-1:0] nr_val,
    input logic [    NET_KINDS-1:0][NET_DEV_W-1:0] pn_val,
    input logic [    NET_KINDS-1:0]                nr_conf,
    input logic [    NET_KINDS-1:0]                pn_conf,
    input logic [    NET_KINDS-1:0]                det_level,
    input logic                                    xc_band,
    input logic [EPISODE_KINDS-1:0]                own,
    input logic [EPISODE_KINDS-1:0]                blamed_ref,
    input logic                                    ref_outlier,
    input logic                                    sec_distrusted,
    input logic                                    pri_blamed
);

  logic [EPISODE_KINDS-1:0] level;
  logic [EPISODE_KINDS-1:0] rise;
  logic [EPISODE_KINDS-1:0] fall;
  logic [EPISODE_KINDS-1:0] lasting;
  logic [EPISODE_KINDS-1:0] own_seen;
  logic [EPISODE_KINDS-1:0] ref_seen;
  logic                     band_eval_seen;
  logic                     move;

  assign level = {xc_band, det_level};

  wtb_prop_episodes u_episodes (
      .clk           (clk),
      .rst_n         (rst_n),
      .eval          (eval),
      .admitted      (admitted),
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
      .own_seen      (own_seen),
      .ref_seen      (ref_seen),
      .band_eval_seen(band_eval_seen),
      .move          (move)
  );

  for (genvar k = 0; k < EPISODE_KINDS; k++) begin : g_kind
    a_one_blame :
    assert property (@(posedge clk) disable iff (!rst_n) !(own[k] && blamed_ref[k]))
    else $error("ASSERTION FAILED: episode %0d blames both sides", k);

    a_blame_in_episode :
    assert property (@(posedge clk) disable iff (!rst_n) own[k] || blamed_ref[k] |-> lasting[k])
    else $error("ASSERTION FAILED: blame of kind %0d outside its episode", k);

    a_blame_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(blamed_ref[k] && own_seen[k]) && (!(level[k] && own_seen[k]) || own[k]) &&
        (!(level[k] && ref_seen[k]) || blamed_ref[k] || own[k]))
    else $error("ASSERTION FAILED: blame of episode %0d changed while it lasted", k);

    a_blame_moved :
    assert property (@(posedge clk) disable iff (!rst_n)
        own[k] && ref_seen[k] && !own_seen[k] |-> move)
    else $error("ASSERTION FAILED: blame of episode %0d moved without evidence", k);

    a_episode_decided :
    assert property (@(posedge clk) disable iff (!rst_n)
        fall[k] |-> own_seen[k] || ref_seen[k] || own[k] || blamed_ref[k])
    else $error("ASSERTION FAILED: episode %0d ended with neither its fault nor fault 26", k);
  end

  a_detector_at_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rise[KIND_PHASE:KIND_FAST] & ~(own[KIND_PHASE:KIND_FAST] |
      blamed_ref[KIND_PHASE:KIND_FAST])) == '0)
  else $error("ASSERTION FAILED: detector episode not decided at its rise");

  a_band_by_evaluation :
  assert property (@(posedge clk) disable iff (!rst_n)
      xc_band && band_eval_seen |-> own[KIND_BAND] || blamed_ref[KIND_BAND])
  else $error("ASSERTION FAILED: band episode not decided by the evaluation after its rise");

  a_move_all :
  assert property (@(posedge clk) disable iff (!rst_n) move |-> blamed_ref == '0)
  else $error("ASSERTION FAILED: reference blame kept against the evidence");

  a_levels :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_outlier == |blamed_ref && sec_distrusted == ref_outlier && pri_blamed == |own)
  else $error("ASSERTION FAILED: fault 26 or the vote levels disagree with the episodes");

endmodule

// Network samples
module wtb_net_sample_sva
  import wtb_pkg::*;
#(
    localparam int unsigned AGE_MIN = 1,
    localparam int unsigned AGE_MAX = 7,
    localparam int unsigned EPOCH_W = 8,
    localparam int unsigned ID_W = 16
) (
    input logic      clk_net,
    input logic      rst_net_pin_n,
    input logic      clk_ref,
    input logic      rst_ref_n,
    input tick_num_t tick_gray,
    input logic      capture,
    input tick_num_t capture_tick,
    input net_time_t capture_time,
    input logic      capture_net_valid,
    input logic      sample_valid,
    input tick_num_t sample_tick,
    input net_time_t sample_time,
    input logic      sample_net_valid
);

  typedef struct packed {
    bit [ID_W-1:0]    id;
    bit [EPOCH_W-1:0] ref_epoch;
    bit [EPOCH_W-1:0] net_epoch;
    bit [TICK_CNT_W-1:0] tick;
    bit [$bits(net_time_t)-1:0] net_time;
    bit net_valid;
  } capture_t;

  function automatic tick_num_t gray_value(tick_num_t code);
    tick_num_t value;
    for (int i = 0; i < TICK_CNT_W; i++) begin
      value[i] = ^(code >> i);
    end
    return value;
  endfunction

  // Epochs of clk_ref: one step per cycle in a clk_ref reset, and one per cycle from the third
  // clk_ref edge of a clk_net reset pin on, when clk_ref has surely seen it. The checker keeps
  // two-state counts, which start at zero without a reset of their own.
  bit [EPOCH_W-1:0] ref_epoch_q;
  bit [EPOCH_W-1:0] net_epoch_q;
  bit [        1:0] net_low_q;

  always_ff @(posedge clk_ref) begin
    if (!rst_ref_n) ref_epoch_q <= ref_epoch_q + 1'b1;
    if (rst_net_pin_n) begin
      net_low_q <= '0;
    end else begin
      if (net_low_q != 2'd3) net_low_q <= net_low_q + 1'b1;
      if (net_low_q >= 2'd2) net_epoch_q <= net_epoch_q + 1'b1;
    end
  end

  // Latest capture, and the same as the last clk_ref edge saw it
  capture_t latest_q;
  capture_t taken_q;
  bit       latest_valid_q;
  bit       taken_valid_q;

  always_ff @(posedge clk_net) begin
    if (capture) begin
      latest_valid_q     <= 1'b1;
      latest_q.id        <= latest_q.id + 1'b1;
      latest_q.ref_epoch <= rst_ref_n ? ref_epoch_q : ref_epoch_q - 1'b1;
      latest_q.net_epoch <= net_epoch_q;
      latest_q.tick      <= capture_tick;
      latest_q.net_time  <= capture_time;
      latest_q.net_valid <= capture_net_valid;
    end
  end

  always_ff @(posedge clk_ref) begin
    taken_valid_q <= latest_valid_q;
    taken_q       <= latest_q;
  end

  // Last sample presented since the clk_ref reset
  bit                         shown_q;
  bit        [      ID_W-1:0] shown_id_q;
  bit        [TICK_CNT_W-1:0] shown_tick_q;
  tick_num_t                  age;

  assign age = gray_value(tick_gray) - sample_tick;

  always_ff @(posedge clk_ref) begin
    if (!rst_ref_n) begin
      shown_q <= 1'b0;
    end else if (sample_valid) begin
      shown_q      <= 1'b1;
      shown_id_q   <= taken_q.id;
      shown_tick_q <= sample_tick;
    end
  end

  a_sample_captured :
  assert property (@(posedge clk_ref) disable iff (!rst_ref_n)
      sample_valid |-> taken_valid_q && taken_q.ref_epoch == ref_epoch_q &&
      taken_q.net_epoch == net_epoch_q && taken_q.tick == sample_tick &&
      taken_q.net_time == sample_time && taken_q.net_valid == sample_net_valid)
  else $error("ASSERTION FAILED: network sample not captured since the last reset");

  a_sample_once :
  assert property (@(posedge clk_ref) disable iff (!rst_ref_n)
      sample_valid |-> !(shown_q && (shown_id_q == taken_q.id || shown_tick_q == sample_tick)))
  else $error("ASSERTION FAILED: network sample presented twice");

  a_sample_age :
  assert property (@(posedge clk_ref) disable iff (!rst_ref_n)
      sample_valid |-> age >= tick_num_t'(AGE_MIN + 1) && age <= tick_num_t'(AGE_MAX + 1))
  else $error("ASSERTION FAILED: network sample outside its age");

endmodule

bind wtb_vote wtb_vote_sva u_vote_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .eval          (check.eval),
    .admitted      (net_state == NET_ADMITTED),
    .nr_val        (check.nr_val),
    .pn_val        (check.pn_val),
    .nr_conf       (check.nr_conf),
    .pn_conf       (check.pn_conf),
    .det_level     ({det_phase, det_slow, det_fast}),
    .xc_band       (xc_band),
    .own           ({fault_band, fault_phase, fault_slow, fault_fast}),
    .blamed_ref    (stat.net_status[15:12]),
    .ref_outlier   (ref_outlier),
    .sec_distrusted(sec_distrusted),
    .pri_blamed    (pri_blamed)
);

bind wtb_net_bridge wtb_net_sample_sva u_net_sample_sva (
    .clk_net          (clk_net),
    .rst_net_pin_n    (rst_net_pin_n),
    .clk_ref          (clk_ref),
    .rst_ref_n        (rst_ref_n),
    .tick_gray        (tick_gray),
    .capture          (capture),
    .capture_tick     (tick_seen),
    .capture_time     ({net_sec, net_nsec}),
    .capture_net_valid(net_valid),
    .sample_valid     (net_out.sample_valid),
    .sample_tick      (net_out.sample_tick),
    .sample_time      (net_out.sample_time),
    .sample_net_valid (net_out.sample_net_valid)
);

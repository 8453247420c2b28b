// Episodes of the vote per kind: rise and fall of the level, the cycles in which the episode's
// blame may show, which blame it has shown, whether an evaluation has come since the rise of the
// open band episode, and the evidence on which a reference blame moves to the primary. A band
// episode may be decided at its fall and show its blame in that cycle.
module wtb_prop_episodes
  import wtb_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     eval,
    input  logic                                     admitted,
    input  logic [    NET_KINDS-1:0][NET_DEV_W-1:0] nr_val,
    input  logic [    NET_KINDS-1:0][NET_DEV_W-1:0] pn_val,
    input  logic [    NET_KINDS-1:0]                nr_conf,
    input  logic [    NET_KINDS-1:0]                pn_conf,
    input  logic [EPISODE_KINDS-1:0]                level,
    input  logic [EPISODE_KINDS-1:0]                own,
    input  logic [EPISODE_KINDS-1:0]                blamed_ref,
    output logic [EPISODE_KINDS-1:0]                rise,
    output logic [EPISODE_KINDS-1:0]                fall,
    output logic [EPISODE_KINDS-1:0]                lasting,
    output logic [EPISODE_KINDS-1:0]                own_seen,
    output logic [EPISODE_KINDS-1:0]                ref_seen,
    output logic                                     band_eval_seen,
    output logic                                     move
);

  logic [EPISODE_KINDS-1:0] level_q;
  logic [EPISODE_KINDS-1:0] own_seen_q;
  logic [EPISODE_KINDS-1:0] ref_seen_q;

  assign rise    = level & ~level_q;
  assign fall    = ~level & level_q;
  assign lasting = level | (fall & EPISODE_KINDS'(1 << KIND_BAND));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_q    <= '0;
      own_seen_q <= '0;
      ref_seen_q <= '0;
    end else begin
      level_q    <= level;
      own_seen_q <= (own_seen_q & ~rise & level) | (own & level);
      ref_seen_q <= (ref_seen_q & ~rise & level) | (blamed_ref & level);
    end
  end

  logic band_eval_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !level[KIND_BAND]) begin
      band_eval_seen_q <= 1'b0;
    end else if (eval && !rise[KIND_BAND]) begin
      band_eval_seen_q <= 1'b1;
    end
  end

  assign own_seen = own_seen_q;
  assign ref_seen = ref_seen_q;
  assign band_eval_seen = band_eval_seen_q;

  // Magnitudes one bit wider than the values, so that -2^31 has its own
  function automatic logic [NET_DEV_W:0] size(logic [NET_DEV_W-1:0] value);
    logic [NET_DEV_W:0] wide;
    wide = {value[NET_DEV_W-1], value};
    return value[NET_DEV_W-1] ? (NET_DEV_W + 1)'(0) - wide : wide;
  endfunction

  logic [NET_KINDS-1:0] pn_above;

  for (genvar k = 0; k < NET_KINDS; k++) begin : g_evidence
    assign pn_above[k] = pn_conf[k] && !nr_conf[k] && (size(pn_val[k]) > size(nr_val[k]));
  end

  assign move = eval && admitted && |pn_above;

endmodule

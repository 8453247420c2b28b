// Episodes of the vote per kind: rise and fall of the level, the cycles in which the episode's
// blame may show, which blame it has shown, and whether an evaluation has come since the rise
// of the open band episode. A band episode may be decided at its fall and show its blame in
// that cycle.
module wtb_prop_episodes
  import wtb_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     eval,
    input  logic [EPISODE_KINDS-1:0] level,
    input  logic [EPISODE_KINDS-1:0] own,
    input  logic [EPISODE_KINDS-1:0] blamed_ref,
    output logic [EPISODE_KINDS-1:0] rise,
    output logic [EPISODE_KINDS-1:0] fall,
    output logic [EPISODE_KINDS-1:0] lasting,
    output logic [EPISODE_KINDS-1:0] own_seen,
    output logic [EPISODE_KINDS-1:0] ref_seen,
    output logic                     band_eval_seen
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

endmodule

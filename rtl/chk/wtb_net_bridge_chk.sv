// Assertions of the network bridge
module wtb_net_bridge_chk
  import wtb_pkg::*;
#(
    parameter int unsigned HOLD_W = $bits(tick_num_t) + $bits(net_time_t) + 1
) (
    input logic                 clk_net,
    input logic                 rst_net_n,
    input logic                 clk_ref,
    input logic                 rst_ref_n,
    input logic                 capture,
    input logic                 flag_q,
    input logic [   HOLD_W-1:0] hold_q,
    input logic [NET_ACT_W-1:0] act_gray_q,
    input logic                 sample_take,
    input logic                 sample_valid_q,
    input logic [   HOLD_W-1:0] sample_q
);

  // Holding register and flag move only at a capture
  property hold_with_capture;
    @(posedge clk_net) disable iff (!rst_net_n) $past(
        rst_net_n
    ) && (hold_q != $past(
        hold_q
    )) |-> $past(
        capture
    );
  endproperty

  property flag_with_capture;
    @(posedge clk_net) disable iff (!rst_net_n) $past(
        rst_net_n
    ) |-> (flag_q != $past(
        flag_q
    )) == $past(
        capture
    );
  endproperty

  assert property (hold_with_capture)
  else $error("ASSERTION FAILED: net holding register changed without a capture");
  assert property (flag_with_capture)
  else $error("ASSERTION FAILED: net flag out of step with the captures");

  // Activity code is a Gray count. Its first step comes one cycle after the reset.
  property act_one_step;
    @(posedge clk_net) disable iff (!rst_net_n) $past(
        rst_net_n, 2
    ) |-> $onehot(
        act_gray_q ^ $past(act_gray_q)
    );
  endproperty

  assert property (act_one_step)
  else $error("ASSERTION FAILED: net activity code moved by other than one bit");

  // Holding register stable while clk_ref reads it
  property hold_stable_at_read;
    @(posedge clk_ref) disable iff (!rst_ref_n) sample_take |-> $stable(
        hold_q
    ) && (hold_q == $past(
        hold_q, 2
    ));
  endproperty

  property valid_one_cycle;
    @(posedge clk_ref) disable iff (!rst_ref_n) sample_valid_q |=> !sample_valid_q;
  endproperty

  property sample_held;
    @(posedge clk_ref) disable iff (!rst_ref_n) $past(
        rst_ref_n
    ) && !sample_valid_q |-> $stable(
        sample_q
    );
  endproperty

  assert property (hold_stable_at_read)
  else $error("ASSERTION FAILED: net holding register changed while clk_ref read it");
  assert property (valid_one_cycle)
  else $error("ASSERTION FAILED: net sample_valid longer than one cycle");
  assert property (sample_held)
  else $error("ASSERTION FAILED: net sample changed without sample_valid");

  // Captures counted in simulation only, through every reset. A sample needs a capture after
  // the sample before it and after the last clk_ref reset cycle, so a flag change made by a
  // reset or a capture from before a clk_ref reset is never shown.
  int unsigned captures = 0;
  int unsigned captures_at_sample = 0;
  int unsigned captures_at_reset = 0;

  always @(posedge clk_net) begin
    if (capture) captures <= captures + 1;
  end

  always @(posedge clk_ref) begin
    if (!rst_ref_n) captures_at_reset <= captures;
    if (rst_ref_n && sample_valid_q) captures_at_sample <= captures;
  end

  property new_capture_per_sample;
    @(posedge clk_ref) disable iff (!rst_ref_n) sample_valid_q |-> captures != captures_at_sample;
  endproperty

  property capture_after_reset;
    @(posedge clk_ref) disable iff (!rst_ref_n) sample_valid_q |-> captures != captures_at_reset;
  endproperty

  property sample_is_last_capture;
    @(posedge clk_ref) disable iff (!rst_ref_n) sample_valid_q |-> sample_q == hold_q;
  endproperty

  assert property (new_capture_per_sample)
  else $error("ASSERTION FAILED: net sample shown twice or without a capture");
  assert property (capture_after_reset)
  else $error("ASSERTION FAILED: net sample without a capture since the clk_ref reset");
  assert property (sample_is_last_capture)
  else $error("ASSERTION FAILED: net sample differs from the last capture");

endmodule

bind wtb_net_bridge wtb_net_bridge_chk u_net_bridge_chk (
    .clk_net       (clk_net),
    .rst_net_n     (rst_net_n),
    .clk_ref       (clk_ref),
    .rst_ref_n     (rst_ref_n),
    .capture       (capture),
    .flag_q        (flag_q),
    .hold_q        (hold_q),
    .act_gray_q    (act_gray_q),
    .sample_take   (sample_take),
    .sample_valid_q(sample_valid_q),
    .sample_q      (sample_q)
);

// Assertions of the self-test
module wtb_selftest_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       enable,
    input logic       decide,
    input logic       round_start,
    input logic       deadline,
    input logic       det_valid,
    input logic       det_ready,
    input logic [1:0] det_check,
    input logic       det_above,
    input logic       det_negative,
    input logic       det_done,
    input logic       det_last,
    input logic       det_open,
    input logic       en_net,
    input logic       net_valid,
    input logic       net_ready,
    input logic       net_done,
    input logic       xc_valid,
    input logic       xc_ready,
    input logic       xc_above,
    input logic       xc_negative,
    input logic       xc_done,
    input logic       xc_last,
    input logic       xc_open,
    input logic       fault_det,
    input logic       fault_xc
);

  // Answer tags take their reset values
  a_reset_state :
  assert property (@(posedge clk) !rst_n |=> !det_last && !xc_last)
  else $error("ASSERTION FAILED: answer tags not cleared by the reset");

  // A request holds its fields until it is taken
  a_det_hold :
  assert property (@(posedge clk) disable iff (!rst_n) det_valid && !det_ready |=>
      det_valid && $stable(
      det_check
  ) && $stable(
      det_above
  ) && $stable(
      det_negative
  ))
  else $error("ASSERTION FAILED: detector injection dropped before it was taken");

  a_xc_hold :
  assert property (@(posedge clk) disable iff (!rst_n) xc_valid && !xc_ready |=>
      xc_valid && $stable(
      xc_above
  ) && $stable(
      xc_negative
  ))
  else $error("ASSERTION FAILED: cross-check injection dropped before it was taken");

  // Each taken injection is answered in the next cycle, and only then
  a_det_answer :
  assert property (@(posedge clk) disable iff (!rst_n) det_done == $past(det_valid && det_ready))
  else $error("ASSERTION FAILED: detector answer without its injection");

  a_net_answer :
  assert property (@(posedge clk) disable iff (!rst_n) en_net |-> net_done == $past(
      net_valid && net_ready
  ))
  else $error("ASSERTION FAILED: network check answer without its injection");

  // The detector and the network checks take every injection in the same cycle
  a_net_with_det :
  assert property (@(posedge clk) disable iff (!rst_n) en_net |->
      (net_valid && net_ready) == (det_valid && det_ready))
  else $error("ASSERTION FAILED: detector and network check injections apart");

  a_no_net_without_en :
  assert property (@(posedge clk) disable iff (!rst_n) !en_net |-> !net_valid)
  else $error("ASSERTION FAILED: network check injection without EN_NET");

  a_xc_answer :
  assert property (@(posedge clk) disable iff (!rst_n) xc_done == $past(xc_valid && xc_ready))
  else $error("ASSERTION FAILED: cross-check answer without its injection");

  // Rounds never overlap and end well before the next decision
  a_round_alone :
  assert property (@(posedge clk) disable iff (!rst_n) round_start |->
      !det_valid && !xc_valid && !det_open && !xc_open)
  else $error("ASSERTION FAILED: a round started while the last one ran");

  // Nothing of a round is left after its deadline
  a_deadline :
  assert property (@(posedge clk) disable iff (!rst_n) deadline |=>
      !det_valid && !xc_valid && !det_open && !xc_open)
  else $error("ASSERTION FAILED: a round still open after its deadline");

  a_det_round_length :
  assert property (@(posedge clk) disable iff (!rst_n) round_start |-> ##7 !det_valid)
  else $error("ASSERTION FAILED: detector injections ran past position 518");

  a_xc_round_length :
  assert property (@(posedge clk) disable iff (!rst_n) round_start |-> ##4 !xc_valid)
  else $error("ASSERTION FAILED: cross-check injections ran past position 515");

  // No round and no injection while disabled
  a_no_round_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) round_start |-> enable)
  else $error("ASSERTION FAILED: round while the self-test is disabled");

  // Fault levels move only at the end of a round, at its deadline or when the decision finds the
  // enable clear
  a_det_level :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      fault_det
  ) |-> $past(
      det_done && det_last
  ) || $past(
      deadline
  ) || $past(
      decide && !enable
  ))
  else $error("ASSERTION FAILED: fault 14 level changed outside a round result");

  a_xc_level :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      fault_xc
  ) |-> $past(
      xc_done && xc_last
  ) || $past(
      deadline
  ) || $past(
      decide && !enable
  ))
  else $error("ASSERTION FAILED: fault 15 level changed outside a round result");

endmodule

bind wtb_selftest wtb_selftest_chk u_selftest_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .enable      (cfg.active.selftest_en),
    .decide      (decide),
    .round_start (round_start),
    .deadline    (deadline),
    .det_valid   (det_valid),
    .det_ready   (det_ready),
    .det_check   (det_check),
    .det_above   (det_above),
    .det_negative(det_negative),
    .det_done    (det_done),
    .det_last    (det_sent_last_q),
    .det_open    (det_open_q),
    .en_net      (EN_NET),
    .net_valid   (net_valid),
    .net_ready   (net_ready),
    .net_done    (net_done),
    .xc_valid    (xc_valid),
    .xc_ready    (xc_ready),
    .xc_above    (xc_above),
    .xc_negative (xc_negative),
    .xc_done     (xc_done),
    .xc_last     (xc_sent_last_q),
    .xc_open     (xc_open_q),
    .fault_det   (fault_det),
    .fault_xc    (fault_xc)
);

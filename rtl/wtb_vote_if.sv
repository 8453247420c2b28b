// Network check results for the vote, and the vote's control of the network checks
interface wtb_vote_if;
  import wtb_pkg::*;

  // one evaluation per slot, values held until the next
  logic                                 eval;
  logic [NET_KINDS-1:0][ NET_DEV_W-1:0] nr_val;
  logic [NET_KINDS-1:0][ NET_DEV_W-1:0] pn_val;
  logic [NET_KINDS-1:0]                 nr_over_on;
  logic [NET_KINDS-1:0]                 pn_over_on;
  logic [NET_KINDS-1:0]                 nr_conf;
  logic [NET_KINDS-1:0]                 pn_conf;
  logic                                 slot_counted;
  logic                                 sample_missing;

  // admission state of the vote, restart of histories and confirmations
  net_state_e                           state;
  logic                                 restart;

  modport check(
      output eval,
      output nr_val,
      output pn_val,
      output nr_over_on,
      output pn_over_on,
      output nr_conf,
      output pn_conf,
      output slot_counted,
      output sample_missing,
      input state,
      input restart
  );

  modport vote(
      input eval,
      input nr_val,
      input pn_val,
      input nr_over_on,
      input pn_over_on,
      input nr_conf,
      input pn_conf,
      input slot_counted,
      input sample_missing,
      output state,
      output restart
  );
endinterface

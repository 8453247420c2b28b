// Network time samples and clk_net levels as seen in clk_ref
interface wtb_net_if;
  import wtb_pkg::*;

  logic      sample_valid;
  tick_num_t sample_tick;
  net_time_t sample_time;
  logic      sample_net_valid;
  logic      net_valid;
  logic      lost;
  logic      in_reset;

  modport bridge(
      output sample_valid,
      output sample_tick,
      output sample_time,
      output sample_net_valid,
      output net_valid,
      output lost,
      output in_reset
  );

  modport sink(
      input sample_valid,
      input sample_tick,
      input sample_time,
      input sample_net_valid,
      input net_valid,
      input lost,
      input in_reset
  );
endinterface

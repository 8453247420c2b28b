// Reference ticks as observed in clk_sys
interface wtb_tick_if;
  import wtb_pkg::*;

  logic         tick;
  logic         skipped;
  tick_num_t    tick_num;
  tick_bundle_t bundle;
  logic         ref_in_reset;

  modport bridge(output tick, output skipped, output tick_num, output bundle, output ref_in_reset);

  modport sink(input tick, input skipped, input tick_num, input bundle, input ref_in_reset);
endinterface

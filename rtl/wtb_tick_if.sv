// Reference ticks and clk_ref levels as observed in clk_sys
interface wtb_tick_if;
  import wtb_pkg::*;

  logic         tick;
  logic         skipped;
  tick_num_t    tick_num;
  tick_bundle_t bundle;
  logic         ref_in_reset;
  logic         sys_lost;
  logic         stall;

  modport bridge(
      output tick,
      output skipped,
      output tick_num,
      output bundle,
      output ref_in_reset,
      output sys_lost,
      output stall
  );

  modport sink(
      input tick,
      input skipped,
      input tick_num,
      input bundle,
      input ref_in_reset,
      input sys_lost,
      input stall
  );
endinterface

// Reference ticks and clk_ref levels as observed in clk_sys
interface wtb_tick_if;
  import wtb_pkg::*;

  logic         tick;
  logic         skipped;
  tick_num_t    tick_num;
  tick_bundle_t bundle;
  logic         hold_corr_new;
  logic         ref_in_reset;
  logic         sys_lost;
  logic         stall;

  // last vote state of a bundle with vote_valid, kept over clk_ref resets and stalls
  net_state_e   net_state_kept;
  logic         sec_distrusted_kept;
  logic         pri_blamed_kept;

  modport bridge(
      output tick,
      output skipped,
      output tick_num,
      output bundle,
      output hold_corr_new,
      output ref_in_reset,
      output sys_lost,
      output stall,
      output net_state_kept,
      output sec_distrusted_kept,
      output pri_blamed_kept
  );

  modport sink(
      input tick,
      input skipped,
      input tick_num,
      input bundle,
      input hold_corr_new,
      input ref_in_reset,
      input sys_lost,
      input stall,
      input net_state_kept,
      input sec_distrusted_kept,
      input pri_blamed_kept
  );
endinterface

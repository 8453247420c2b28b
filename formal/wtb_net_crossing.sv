// Network sample bridge with the reset synchronizers of clk_net and clk_ref, flat ports, and
// the clk_net capture that the proof harness reads
module wtb_net_crossing
  import wtb_pkg::*;
(
    input  logic                       clk_net,
    input  logic                       clk_ref,
    input  logic                       rst_net_pin_n,
    input  logic                       rst_ref_pin_n,
    input  logic      [ NET_SEC_W-1:0] net_sec,
    input  logic      [NET_NSEC_W-1:0] net_nsec,
    input  logic                       net_valid,
    input  tick_num_t                  tick_gray,
    output logic                       rst_net_n,
    output logic                       rst_ref_n,
    output logic                       capture,
    output tick_num_t                  capture_tick,
    output logic                       sample_valid,
    output tick_num_t                  sample_tick,
    output logic      [ NET_SEC_W-1:0] sample_sec,
    output logic      [NET_NSEC_W-1:0] sample_nsec,
    output logic                       sample_net_valid
);

  wtb_reset_sync u_net_reset (
      .clk      (clk_net),
      .rst_pin_n(rst_net_pin_n),
      .rst_n    (rst_net_n)
  );

  wtb_reset_sync u_ref_reset (
      .clk      (clk_ref),
      .rst_pin_n(rst_ref_pin_n),
      .rst_n    (rst_ref_n)
  );

  wtb_net_if net ();

  wtb_net_bridge u_bridge (
      .clk_net      (clk_net),
      .rst_net_n    (rst_net_n),
      .rst_net_pin_n(rst_net_pin_n),
      .net_sec      (net_sec),
      .net_nsec     (net_nsec),
      .net_valid    (net_valid),
      .clk_ref      (clk_ref),
      .rst_ref_n    (rst_ref_n),
      .tick_gray    (tick_gray),
      .net_out      (net)
  );

  assign capture          = u_bridge.capture;
  assign capture_tick     = u_bridge.tick_seen;
  assign sample_valid     = net.sample_valid;
  assign sample_tick      = net.sample_tick;
  assign sample_sec       = net.sample_time.sec;
  assign sample_nsec      = net.sample_time.nsec;
  assign sample_net_valid = net.sample_net_valid;

endmodule

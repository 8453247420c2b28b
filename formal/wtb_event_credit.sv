// Sys-side fault event crossing with both reset synchronizers, and the clk_sys state the
// credit check of the proof harness reads
module wtb_event_credit (
    input  logic clk_sys,
    input  logic clk_ref,
    input  logic rst_sys_pin_n,
    input  logic rst_ref_pin_n,
    input  logic level,
    output logic rst_sys_n,
    output logic rst_ref_n,
    output logic pulse,
    output logic in_flight,
    output logic waiting
);

  wtb_reset_sync u_sys_reset (
      .clk      (clk_sys),
      .rst_pin_n(rst_sys_pin_n),
      .rst_n    (rst_sys_n)
  );

  wtb_reset_sync u_ref_reset (
      .clk      (clk_ref),
      .rst_pin_n(rst_ref_pin_n),
      .rst_n    (rst_ref_n)
  );

  wtb_event_bridge u_bridge (
      .clk_sys  (clk_sys),
      .rst_sys_n(rst_sys_n),
      .clk_ref  (clk_ref),
      .rst_ref_n(rst_ref_n),
      .level    (level),
      .pulse    (pulse)
  );

  assign in_flight = u_bridge.in_flight_q;
  assign waiting   = u_bridge.waiting_q;

endmodule

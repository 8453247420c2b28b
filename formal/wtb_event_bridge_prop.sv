// Proof harness of the sys-side fault event crossing on two free-running clocks: at most one
// event is in flight, clk_ref sees no pulse that clk_sys did not send, and clk_sys sends no
// event that it did not see. The rules are checked until the first reset after the start.
module wtb_event_bridge_prop (
    input logic clk_sys,
    input logic rst_sys_n,
    input logic clk_ref,
    input logic rst_ref_n,
    input logic level
);

  localparam int unsigned FLIGHT_W = 2;

  logic pulse;

  wtb_event_bridge u_bridge (
      .clk_sys  (clk_sys),
      .rst_sys_n(rst_sys_n),
      .clk_ref  (clk_ref),
      .rst_ref_n(rst_ref_n),
      .level    (level),
      .pulse    (pulse)
  );

  // Both sides start in reset, and neither leaves it before the other has seen a clock edge
  // in reset, as at power-up
  logic sys_started_q = 1'b0;
  logic ref_started_q = 1'b0;

  always_comb begin
    if (!sys_started_q || !ref_started_q) assume (!rst_sys_n && !rst_ref_n);
  end

  always_ff @(posedge clk_sys) sys_started_q <= 1'b1;
  always_ff @(posedge clk_ref) ref_started_q <= 1'b1;

  // Events in flight, as sends in clk_sys less pulses in clk_ref. Both counts wrap, and their
  // difference modulo 4 is exact while it stays 0 or 1.
  logic [FLIGHT_W-1:0] sent_q = '0;
  logic [FLIGHT_W-1:0] pulses_q = '0;
  logic [FLIGHT_W-1:0] in_flight;

  always_ff @(posedge clk_sys) begin
    if (rst_sys_n && u_bridge.send) sent_q <= sent_q + 1'b1;
  end

  always_ff @(posedge clk_ref) begin
    if (rst_ref_n && pulse) pulses_q <= pulses_q + 1'b1;
  end

  assign in_flight = sent_q - pulses_q;

  // An event seen and not yet sent. Merged events are sent once, so a send with no event
  // waiting is a duplicated or invented one.
  logic waiting_q = 1'b0;
  logic send_unowed_q = 1'b0;

  always_ff @(posedge clk_sys) begin
    if (rst_sys_n && u_bridge.event_seen && !u_bridge.send) waiting_q <= 1'b1;
    if (rst_sys_n && u_bridge.send && !u_bridge.event_seen) begin
      if (!waiting_q) send_unowed_q <= 1'b1;
      waiting_q <= 1'b0;
    end
  end

  // With no reset after the start, nothing is duplicated or invented
  logic sys_reset_seen_q = 1'b0;
  logic ref_reset_seen_q = 1'b0;

  always_ff @(posedge clk_sys) if (sys_started_q && !rst_sys_n) sys_reset_seen_q <= 1'b1;
  always_ff @(posedge clk_ref) if (ref_started_q && !rst_ref_n) ref_reset_seen_q <= 1'b1;

  always_comb begin
    if (!sys_reset_seen_q && !ref_reset_seen_q) begin
      assert (in_flight <= FLIGHT_W'(1));
      assert (!send_unowed_q);
      cover (pulses_q == 2'd3);
    end
  end

endmodule

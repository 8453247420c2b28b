// Proof harness of the sys-side fault event crossing over repeated resets of either domain.
// It runs on the proof's own step clock, which only the Yosys reader takes, so the crossing
// and its references into the RTL sit one level down. Clocks and reset pins follow the rules
// of wtb_prop_clocks.
module wtb_event_resets_prop #(
    parameter SYS_EDGES_MIN = 0
) (
    input clk_sys_in,
    input clk_ref_in,
    input rst_sys_pin_in,
    input rst_ref_pin_in,
    input level
);

  localparam CREDIT_MAX = 3;

  wire clk_sys;
  wire clk_ref;
  wire rst_sys_pin_n;
  wire rst_ref_pin_n;
  wire sys_rise;
  wire ref_rise;

  wtb_prop_clocks #(
      .SYS_EDGES_MIN(SYS_EDGES_MIN)
  ) u_clocks (
      .clk_sys_in    (clk_sys_in),
      .clk_ref_in    (clk_ref_in),
      .rst_sys_pin_in(rst_sys_pin_in),
      .rst_ref_pin_in(rst_ref_pin_in),
      .clk_sys       (clk_sys),
      .clk_ref       (clk_ref),
      .rst_sys_pin_n (rst_sys_pin_n),
      .rst_ref_pin_n (rst_ref_pin_n),
      .sys_rise      (sys_rise),
      .ref_rise      (ref_rise)
  );

  wire rst_sys_n;
  wire rst_ref_n;
  wire pulse;
  wire in_flight;
  wire waiting;

  wtb_event_credit u_crossing (
      .clk_sys      (clk_sys),
      .clk_ref      (clk_ref),
      .rst_sys_pin_n(rst_sys_pin_n),
      .rst_ref_pin_n(rst_ref_pin_n),
      .level        (level),
      .rst_sys_n    (rst_sys_n),
      .rst_ref_n    (rst_ref_n),
      .pulse        (pulse),
      .in_flight    (in_flight),
      .waiting      (waiting)
  );

  // Credit of undelivered events
  //
  // An event is a rising edge of the level as clk_sys samples it out of reset, and every
  // pulse that clk_ref takes out of reset spends one. The credit is held at CREDIT_MAX,
  // because the crossing merges events and never owes more than two. A clk_ref reset clears
  // the fault unit, so the credit is cut to one. That one stands for the waiting events
  // merged into a single send, or for an event in flight, which the crossing sends again
  // unless its acknowledge had reached clk_sys. A sys_rise or ref_rise of this step is the
  // clock edge of the next one, which samples the values of this step.
  reg  [1:0] credit_q = 2'd0;
  reg        level_q = 1'b0;
  wire       event_sys = sys_rise && rst_sys_n && level && !level_q;
  wire       take = ref_rise && rst_ref_n && pulse;
  wire       carry = credit_q != 2'd0 || in_flight || waiting;
  reg  [1:0] credit_next;

  always @* begin
    credit_next = credit_q;
    if (take && credit_next != 2'd0) credit_next = credit_next - 2'd1;
    if (ref_rise && !rst_ref_n) credit_next = {1'b0, carry};
    if (event_sys && credit_next != CREDIT_MAX) credit_next = credit_next + 2'd1;
  end

  always @($global_clock) begin
    credit_q <= credit_next;
    if (sys_rise) level_q <= rst_sys_n && level;
  end

  // Properties, each one expression per step
  always @* begin
    // every pulse is paid for by an undelivered event
    if (take) assert (credit_q != 2'd0);
  end

endmodule

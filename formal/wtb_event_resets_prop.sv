// Proof harness of the sys-side fault event crossing over repeated resets of either domain.
// It runs on the proof's own step clock, which only the Yosys reader takes, so the crossing
// and its references into the RTL sit one level down.
module wtb_event_resets_prop #(
    parameter SYS_EDGES_MIN = 0
) (
    input clk_sys_in,
    input clk_ref_in,
    input rst_sys_pin_in,
    input rst_ref_pin_in,
    input level
);

  localparam RESET_REF_CYCLES = 3;
  localparam CREDIT_MAX = 3;

  // Clocks and reset pins take the free inputs one step late, so every rule below reads
  // registers and inputs only. The clocks are asynchronous to each other.
  reg clk_sys = 1'b0;
  reg clk_ref = 1'b0;
  reg rst_sys_pin_n = 1'b0;
  reg rst_ref_pin_n = 1'b0;

  wire sys_rise = clk_sys_in && !clk_sys;
  wire ref_rise = clk_ref_in && !clk_ref;

  always @($global_clock) begin
    clk_sys       <= clk_sys_in;
    clk_ref       <= clk_ref_in;
    rst_sys_pin_n <= rst_sys_pin_in;
    rst_ref_pin_n <= rst_ref_pin_in;
  end

  // Reset pins
  //
  // Both pins are low at power-up. A pin rises only after it has been low for 3 clk_ref
  // cycles, counted in rising edges of clk_ref while it was low.
  reg [1:0] sys_low_q = 2'd0;
  reg [1:0] ref_low_q = 2'd0;

  always @($global_clock) begin
    if (rst_sys_pin_in) sys_low_q <= 2'd0;
    else if (ref_rise && sys_low_q != 2'd3) sys_low_q <= sys_low_q + 2'd1;
    if (rst_ref_pin_in) ref_low_q <= 2'd0;
    else if (ref_rise && ref_low_q != 2'd3) ref_low_q <= ref_low_q + 2'd1;
  end

  always @* begin
    if (rst_sys_pin_in && !rst_sys_pin_n) assume (sys_low_q >= RESET_REF_CYCLES);
    if (rst_ref_pin_in && !rst_ref_pin_n) assume (ref_low_q >= RESET_REF_CYCLES);
  end

  // Clock rates
  //
  // With SYS_EDGES_MIN set, clk_sys has at least that many rising edges between two rising
  // edges of clk_ref, so it neither stalls nor runs slower than clk_ref. Without it, both
  // clocks are free, and either may stop for any time.
  reg       ref_seen_q = 1'b0;
  reg [2:0] sys_edges_q = 3'd0;

  always @($global_clock) begin
    if (ref_rise) begin
      ref_seen_q  <= 1'b1;
      sys_edges_q <= 3'd0;
    end else if (sys_rise && sys_edges_q < SYS_EDGES_MIN) begin
      sys_edges_q <= sys_edges_q + 3'd1;
    end
  end

  always @* begin
    if (SYS_EDGES_MIN != 0 && ref_rise && ref_seen_q) assume (sys_edges_q >= SYS_EDGES_MIN);
  end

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

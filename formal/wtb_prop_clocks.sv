// Free clocks and reset pins of a two-domain proof on the proof's step clock
module wtb_prop_clocks #(
    parameter SYS_EDGES_MIN = 0
) (
    input      clk_sys_in,
    input      clk_ref_in,
    input      rst_sys_pin_in,
    input      rst_ref_pin_in,
    output reg clk_sys,
    output reg clk_ref,
    output reg rst_sys_pin_n,
    output reg rst_ref_pin_n,
    output     sys_rise,
    output     ref_rise
);

  localparam RESET_REF_CYCLES = 3;

  // Clocks and reset pins take the free inputs one step late, so every rule reads registers
  // and inputs only. The clocks are asynchronous to each other. A rise of this step is the
  // clock edge of the next one, which samples the values of this step.
  initial begin
    clk_sys       = 1'b0;
    clk_ref       = 1'b0;
    rst_sys_pin_n = 1'b0;
    rst_ref_pin_n = 1'b0;
  end

  assign sys_rise = clk_sys_in && !clk_sys;
  assign ref_rise = clk_ref_in && !clk_ref;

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

endmodule

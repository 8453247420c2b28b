// Assertions for the lockstep delay lines and comparators, bound to both copies
module wtb_lockstep_chk #(
    parameter int unsigned OUTPUT_W = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                copy_rst_n,
    input logic [OUTPUT_W-1:0] main_outputs,
    input logic [OUTPUT_W-1:0] copy_outputs,
    input logic                mismatch
);

  // Own two-cycle delay of the main outputs and of the reset
  logic [OUTPUT_W-1:0] main_d1_q;
  logic [OUTPUT_W-1:0] main_d2_q;
  logic [         2:0] run_q;

  always_ff @(posedge clk) begin
    main_d1_q <= main_outputs;
    main_d2_q <= main_d1_q;
    run_q     <= {run_q[1:0], rst_n};
  end

  logic compared;
  logic differ;

  assign compared = &run_q && rst_n;
  assign differ   = copy_outputs != main_d2_q;

  // The copy leaves reset two cycles after the main unit
  a_copy_reset :
  assert property (@(posedge clk) !rst_n |=> !copy_rst_n ##1 !copy_rst_n)
  else $error("ASSERTION FAILED: lockstep copy left reset early");

  a_copy_in_reset :
  assert property (@(posedge clk) !rst_n |-> !copy_rst_n)
  else $error("ASSERTION FAILED: lockstep copy out of reset while the domain is in reset");

  a_copy_run :
  assert property (@(posedge clk) compared |-> copy_rst_n)
  else $error("ASSERTION FAILED: lockstep copy still in reset");

  // Every difference is flagged in the next cycle, and nothing else raises the flag
  a_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) compared && differ |=> mismatch)
  else $error("ASSERTION FAILED: lockstep difference not flagged");

  a_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !mismatch ##1 mismatch |-> $past(
      compared && differ
  ))
  else $error("ASSERTION FAILED: lockstep mismatch without a difference");

  // Sticky until the reset of the domain
  a_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) mismatch |=> mismatch)
  else $error("ASSERTION FAILED: lockstep mismatch fell without a reset");

endmodule

bind wtb_lockstep_cmp wtb_lockstep_chk #(
    .OUTPUT_W(OUTPUT_W)
) u_lockstep_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .copy_rst_n  (copy_rst_n),
    .main_outputs(main_outputs),
    .copy_outputs(copy_outputs),
    .mismatch    (mismatch)
);

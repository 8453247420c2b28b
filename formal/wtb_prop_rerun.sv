// A lockstep comparator that was comparing has seen its domain reset again
module wtb_prop_rerun (
    input  logic clk,
    input  logic rst_n,
    input  logic started,
    input  logic comparing,
    output logic rerun
);

  logic comparing_q;
  logic rerun_q;

  always_ff @(posedge clk) begin
    comparing_q <= comparing;
    if (!started) rerun_q <= 1'b0;
    else if (!rst_n && comparing_q) rerun_q <= 1'b1;
  end

  assign rerun = rerun_q;

endmodule

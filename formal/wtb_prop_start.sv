// Start of a proof: the unit is held in reset until the first clock edge
module wtb_prop_start (
    input  logic clk,
    input  logic rst_n,
    output logic started
);

  logic started_q = 1'b0;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign started = started_q;

endmodule

// Reset synchronizer, asynchronous assert and synchronous deassert
module wtb_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_pin_n,
    output logic rst_n
);

  // The only asynchronous reset in the block. Its output is used as a synchronous
  // reset everywhere else, so it must reach every flop within one clock period.
  logic [STAGES-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_pin_n) begin
    if (!rst_pin_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n = stage_q[STAGES-1];

endmodule

// Two-flop synchronizer for a small code whose bits can all change at once, as they do when the
// sending side is reset. The code counts as stable when two consecutive synchronized samples
// agree, so a code caught half changed is never acted on.
module wtb_code_sync #(
    parameter int unsigned WIDTH = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q,
    output logic             stable
);

  logic [WIDTH-1:0] sync;
  logic [WIDTH-1:0] prev_q;

  wtb_sync #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (d),
      .q    (sync)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_q <= RESET_VALUE;
    end else begin
      prev_q <= sync;
    end
  end

  assign q      = sync;
  assign stable = sync == prev_q;

endmodule

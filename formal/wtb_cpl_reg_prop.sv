// Proof harness of the complement register: it reports no mismatch without a flipped bit, and
// its value holds or takes the input whole, with the unused bits at their reset value
module wtb_cpl_reg_prop #(
    parameter int unsigned WIDTH = 12,
    parameter logic [WIDTH-1:0] RESET_VALUE = 12'hA5C,
    parameter logic [WIDTH-1:0] USED = 12'hF3D
) (
    input logic             clk,
    input logic             rst_n,
    input logic             we,
    input logic [WIDTH-1:0] d
);

  logic [WIDTH-1:0] q;
  logic             mismatch;

  wtb_cpl_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE),
      .USED       (USED)
  ) u_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (we),
      .d       (d),
      .q       (q),
      .mismatch(mismatch)
  );

  // The proof starts in reset
  logic started_q;

  wtb_prop_start u_start (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started_q)
  );

  // Expected value after this edge
  logic [WIDTH-1:0] q_next_q;

  always_ff @(posedge clk) begin
    if (!rst_n) q_next_q <= RESET_VALUE;
    else if (we) q_next_q <= (d & USED) | (RESET_VALUE & ~USED);
    else q_next_q <= q;
  end

  // Properties, each one expression per clock
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      assert (q == q_next_q);
      assert (!mismatch);
    end
  end

endmodule

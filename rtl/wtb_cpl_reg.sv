// Register kept together with its bitwise complement
module wtb_cpl_reg #(
    parameter int unsigned WIDTH = 32,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             we,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q,
    output logic             mismatch
);

  // A flipped bit in either copy shows up as mismatch one cycle later. The compare is
  // registered because WIDTH can be a whole configuration set.
  logic [WIDTH-1:0] value_q;
  logic [WIDTH-1:0] cpl_q;
  logic             mismatch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value_q <= RESET_VALUE;
      cpl_q   <= ~RESET_VALUE;
    end else if (we) begin
      value_q <= d;
      cpl_q   <= ~d;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mismatch_q <= 1'b0;
    end else begin
      mismatch_q <= (value_q ^ cpl_q) != '1;
    end
  end

  assign q = value_q;
  assign mismatch = mismatch_q;

endmodule

// Register kept together with its bitwise complement
module wtb_cpl_reg #(
    parameter int unsigned WIDTH = 32,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0,
    parameter logic [WIDTH-1:0] USED = '1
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
  //
  // Synthesis can prove that cpl_q is always ~value_q and would then drop cpl_q and fold
  // the compare to zero. dont_touch keeps both copies, each with its own input gates, and
  // keep holds the compare register, so the check survives into the netlist. For the same
  // reason the bits outside USED are not registers at all: kept flops with a constant input
  // would only cost area.
  (* dont_touch = "true" *) logic [WIDTH-1:0] value_q;
  (* dont_touch = "true" *) logic [WIDTH-1:0] cpl_q;
  (* keep = "true" *)       logic             mismatch_q;

  for (genvar i = 0; i < WIDTH; i++) begin : g_bit
    if (USED[i]) begin : g_stored
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          value_q[i] <= RESET_VALUE[i];
          cpl_q[i]   <= ~RESET_VALUE[i];
        end else if (we) begin
          value_q[i] <= d[i];
          cpl_q[i]   <= ~d[i];
        end
      end
    end else begin : g_fixed
      assign value_q[i] = RESET_VALUE[i];
      assign cpl_q[i]   = ~RESET_VALUE[i];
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

  // Unused inputs
  logic unused_data;
  assign unused_data = ^(d & ~USED);

endmodule

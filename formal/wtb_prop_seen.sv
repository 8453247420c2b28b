// Each level seen high since reset
module wtb_prop_seen #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] level,
    output logic [WIDTH-1:0] seen
);

  logic [WIDTH-1:0] seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else begin
      seen_q <= seen_q | level;
    end
  end

  assign seen = seen_q;

endmodule

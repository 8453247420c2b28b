// Delay lines, delayed reset and comparator shared by both lockstep copies
module wtb_lockstep_cmp #(
    parameter int unsigned INPUT_W  = 1,
    parameter int unsigned OUTPUT_W = 1,
    parameter int unsigned LAG      = 2
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [ INPUT_W-1:0] inputs,
    output logic [ INPUT_W-1:0] copy_inputs,
    output logic                copy_rst_n,
    input  logic [OUTPUT_W-1:0] main_outputs,
    input  logic [OUTPUT_W-1:0] copy_outputs,
    output logic                mismatch
);

  // The delay lines carry data only. The copy ignores its inputs while it is in reset,
  // and the comparator waits until the main outputs are from after the reset.
  logic [LAG-1:0][ INPUT_W-1:0] inputs_q;
  logic [LAG-1:0][OUTPUT_W-1:0] main_q;

  always_ff @(posedge clk) begin
    inputs_q <= {inputs_q[LAG-2:0], inputs};
    main_q   <= {main_q[LAG-2:0], main_outputs};
  end

  assign copy_inputs = inputs_q[LAG-1];

  // Delayed reset
  logic [LAG-1:0] reset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_q <= '0;
    end else begin
      reset_q <= {reset_q[LAG-2:0], 1'b1};
    end
  end

  // The copy follows the domain into reset at once, because reset_q itself is only
  // cleared at the first edge and starts from any value.
  assign copy_rst_n = rst_n && reset_q[LAG-1];

  // Comparator
  logic compare;
  logic mismatch_q;

  assign compare = rst_n && (&reset_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mismatch_q <= 1'b0;
    end else if (compare && (copy_outputs != main_q[LAG-1])) begin
      mismatch_q <= 1'b1;
    end
  end

  assign mismatch = mismatch_q;

endmodule

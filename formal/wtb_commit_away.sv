// Cycles of a pending commit with clk_ref away, and whether the shadow set was loaded since
// the commit became pending. An observed tick shows clk_ref running again and restarts the
// count. A rollback load wins over the timeout and delays it by one cycle, so its cycle is not
// counted.
module wtb_commit_away #(
    parameter int unsigned TIMEOUT_W = 16
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               pending,
    input  logic               tick,
    input  logic               ref_in_reset,
    input  logic               ref_stalled,
    input  logic               active_we,
    input  logic               active_from_lkg,
    output logic [TIMEOUT_W:0] away,
    output logic               loaded
);

  always_ff @(posedge clk) begin
    if (!rst_n || !pending) begin
      away   <= '0;
      loaded <= 1'b0;
    end else begin
      if (active_we && !active_from_lkg) loaded <= 1'b1;
      if (!(ref_in_reset || ref_stalled) || tick) away <= '0;
      else if (away != '1 && !(active_we && active_from_lkg)) away <= away + 1'b1;
    end
  end

endmodule

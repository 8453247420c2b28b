// Proof harness of the output stage: the output never decreases while valid, and a held
// output raises the monotonic fault
module wtb_out_stage_prop
  import wtb_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input time_t                     pri_time_in,
    input time_t                     int_time_in,
    input logic                      int_full_in,
    input logic                      int_corr_apply_in,
    input logic signed [       31:0] int_corr_in,
    input logic                      select_secondary,
    input logic                      switch_to_secondary_in,
    input logic                      switch_to_primary_in,
    input logic                      clear_offset_in,
    input logic                      source_valid_in,
    input logic        [        3:0] status_in,
    input inc_t                      inc,
    input logic        [       31:0] step
);

  time_t      out_time;
  logic       out_valid;
  tb_status_t out_status;
  logic       monotonic_fault;

  // The controller drives a one-hot select
  wtb_out_stage u_stage (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pri_time_in           (pri_time_in),
      .int_time_in           (int_time_in),
      .int_full_in           (int_full_in),
      .int_corr_apply_in     (int_corr_apply_in),
      .int_corr_in           (int_corr_in),
      .select_in             ({select_secondary, !select_secondary}),
      .switch_to_secondary_in(switch_to_secondary_in),
      .switch_to_primary_in  (switch_to_primary_in),
      .clear_offset_in       (clear_offset_in),
      .source_valid_in       (source_valid_in),
      .status_in             (status_in),
      .inc                   (inc),
      .step                  (step),
      .out_time              (out_time),
      .out_valid             (out_valid),
      .out_status            (out_status),
      .monotonic_fault       (monotonic_fault)
  );

  // The proof starts in reset
  logic started_q;

  wtb_prop_start u_start (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started_q)
  );

  // Previous output
  time_t out_time_q;
  logic  out_valid_q;
  logic  checking_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_time_q  <= '0;
      out_valid_q <= 1'b0;
      checking_q  <= 1'b0;
    end else begin
      out_time_q  <= out_time;
      out_valid_q <= out_valid;
      checking_q  <= 1'b1;
    end
  end

  // Properties, each one expression per clock
  always_ff @(posedge clk) begin
    if (started_q && rst_n && checking_q) begin
      // the output never decreases while it stays valid
      assert (!(out_valid && out_valid_q) || out_time >= out_time_q);
      // a held output is reported
      assert (!out_status.guard_hold || monotonic_fault);
    end
  end

endmodule

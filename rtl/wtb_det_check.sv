// One detector check: threshold compare, N-of-M confirmation and hysteresis
// A compare request carries a value in counts and a self-test tag. An untagged request is an
// evaluation: it shifts the over and under histories and updates the fault level. A tagged
// request uses the same compare logic but only drives the self-test result.
module wtb_det_check
  import wtb_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  cmp_valid,
    input  logic                  cmp_selftest,
    input  logic [     DEV_W-1:0] cmp_value,
    input  logic [     THR_W-1:0] thr_on,
    input  logic [     THR_W-1:0] thr_off,
    input  logic [    NOFM_W-1:0] confirm_n,
    input  logic [    NOFM_W-1:0] confirm_m,
    input  logic [SLOT_IDX_W-1:0] slot_index,
    output logic                  fault,
    output logic [SLOT_IDX_W-1:0] first_slot,
    output logic                  selftest_done,
    output logic                  selftest_over,
    output logic                  selftest_under
);

  localparam int unsigned COUNT_W = $clog2(NOFM_MAX + 1);
  localparam logic [DEV_W-1:0] ABS_MAX = {1'b0, {(DEV_W - 1) {1'b1}}};

  logic [  NOFM_MAX-1:0] over_hist_q;
  logic [  NOFM_MAX-2:0] under_hist_q;
  logic                  fault_q;
  logic [SLOT_IDX_W-1:0] first_slot_q;
  logic                  selftest_done_q;
  logic                  selftest_over_q;
  logic                  selftest_under_q;

  // Magnitude, saturated at the most negative value
  logic [     DEV_W-1:0] magnitude;
  logic                  over;
  logic                  under;

  always_comb begin
    if (!cmp_value[DEV_W-1]) begin
      magnitude = cmp_value;
    end else if (cmp_value == {1'b1, {(DEV_W - 1) {1'b0}}}) begin
      magnitude = ABS_MAX;
    end else begin
      magnitude = -cmp_value;
    end
  end

  assign over  = magnitude > DEV_W'(thr_on);
  assign under = magnitude < DEV_W'(thr_off);

  // Confirmation window mask
  logic [NOFM_MAX-1:0] window_mask;

  always_comb begin
    window_mask = '0;
    for (int unsigned i = 0; i < NOFM_MAX; i++) begin
      window_mask[i] = i < 32'(confirm_m);
    end
  end

  // Histories including this evaluation
  logic [NOFM_MAX-1:0] over_next;
  logic [NOFM_MAX-1:0] under_next;
  logic [ COUNT_W-1:0] over_count;
  logic                confirm;
  logic                release_fault;
  logic                episode_start;

  assign over_next  = {over_hist_q[NOFM_MAX-2:0], over};
  assign under_next = {under_hist_q, under};

  always_comb begin
    over_count = '0;
    for (int unsigned i = 0; i < NOFM_MAX; i++) begin
      over_count = over_count + COUNT_W'(over_next[i] & window_mask[i]);
    end
  end

  assign confirm       = (confirm_n != '0) && (over_count >= COUNT_W'(confirm_n));
  assign release_fault = (under_next & window_mask) == window_mask;
  assign episode_start = over && ((over_hist_q & window_mask) == '0);

  // Evaluation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      over_hist_q  <= '0;
      under_hist_q <= '0;
      fault_q      <= 1'b0;
      first_slot_q <= '0;
    end else if (cmp_valid && !cmp_selftest) begin
      over_hist_q  <= over_next;
      under_hist_q <= under_next[NOFM_MAX-2:0];
      if (!fault_q) begin
        fault_q <= confirm;
        if (episode_start) begin
          first_slot_q <= slot_index;
        end
      end else begin
        fault_q <= !release_fault;
      end
    end
  end

  // Self-test result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      selftest_done_q  <= 1'b0;
      selftest_over_q  <= 1'b0;
      selftest_under_q <= 1'b0;
    end else begin
      selftest_done_q <= cmp_valid && cmp_selftest;
      if (cmp_valid && cmp_selftest) begin
        selftest_over_q  <= over;
        selftest_under_q <= under;
      end
    end
  end

  assign fault          = fault_q;
  assign first_slot     = first_slot_q;
  assign selftest_done  = selftest_done_q;
  assign selftest_over  = selftest_over_q;
  assign selftest_under = selftest_under_q;

endmodule

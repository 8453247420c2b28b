// Windows, phase and checks of one network slot-deviation series (NR or PN)
// Every slot deviation is added to a running sum that goes into a 64-entry history, so a window is
// the running sum minus the entry of its length back, and a leaky sum gives the phase. The fast,
// slow and phase values are compared by the detector's check, which also serves self-test
// injections in the cycles without an evaluation.
module wtb_net_series
  import wtb_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // restart: sums, phase and history cleared, checks cleared at the next compare
    input  logic                                 clear,
    input  logic                                 dev_valid,
    input  logic [ NET_DEV_W-1:0]                dev,
    input  logic [           2:0]                fast_shift,
    input  logic [           2:0]                slow_shift,
    input  logic [          15:0]                phase_leak,
    input  logic [ NET_KINDS-1:0][NET_THR_W-1:0] thr_on,
    input  logic [ NET_KINDS-1:0][NET_THR_W-1:0] thr_off,
    input  logic [ NET_KINDS-1:0][   NOFM_W-1:0] confirm_n,
    input  logic [ NET_KINDS-1:0][   NOFM_W-1:0] confirm_m,
    input  logic [SLOT_IDX_W-1:0]                slot_index,
    input  logic                                 compare,
    input  logic                                 checks_clear,
    input  logic                                 inject,
    input  logic [           1:0]                inj_check,
    input  logic [ NET_DEV_W-1:0]                inj_value,
    output logic [ NET_KINDS-1:0][NET_DEV_W-1:0] value,
    output logic [ NET_KINDS-1:0]                over_on,
    output logic [ NET_KINDS-1:0]                confirmed,
    output logic [ NET_KINDS-1:0]                inj_done,
    output logic [ NET_KINDS-1:0]                inj_over,
    output logic [ NET_KINDS-1:0]                inj_under
);

  localparam int unsigned HIST_IDX_W = $clog2(HIST_DEPTH);
  localparam int unsigned HIST_CNT_W = HIST_IDX_W + 1;
  localparam int unsigned PHASE_FRAC_W = 8;
  localparam int unsigned PHASE_W = NET_DEV_W + PHASE_FRAC_W;
  localparam logic signed [PHASE_W:0] PHASE_HIGH = (PHASE_W + 1)'((64'sd1 <<< (PHASE_W - 1)) - 1);
  localparam logic signed [PHASE_W:0] PHASE_LOW = -(PHASE_W + 1)'(64'sd1 <<< (PHASE_W - 1));

  // History reads, registered one cycle ahead of the write
  logic [HIST_IDX_W-1:0]                 write_index_q;
  logic [HIST_CNT_W-1:0]                 fill_q;
  logic [           1:0][           2:0] shift;
  logic [           1:0][HIST_CNT_W-1:0] span;
  logic [           1:0][HIST_IDX_W-1:0] read_index;
  logic [           1:0][ NET_DEV_W-1:0] read_data;
  logic [           1:0][ NET_DEV_W-1:0] older;
  logic [ NET_DEV_W-1:0]                 run_sum_q;
  logic [ NET_DEV_W-1:0]                 sum_next;

  assign shift    = {slow_shift, fast_shift};
  assign sum_next = run_sum_q + dev;

  for (genvar window = 0; window < 2; window++) begin : g_window
    assign span[window]       = HIST_CNT_W'(1) << shift[window];
    assign read_index[window] = write_index_q - HIST_IDX_W'(span[window]);
    assign older[window]      = (fill_q >= span[window]) ? read_data[window] : '0;
  end

  wtb_regfile #(
      .DEPTH     (HIST_DEPTH),
      .WIDTH     (NET_DEV_W),
      .READ_PORTS(2),
      .READ_REG  (1'b1),
      .RESET     (1'b0)
  ) u_history (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (dev_valid),
      .waddr(write_index_q),
      .wdata(sum_next),
      .raddr(read_index),
      .rdata(read_data)
  );

  // Leaky phase in Q.8, saturated before the leak
  logic signed [PHASE_W-1:0] phase_q;
  logic signed [  PHASE_W:0] phase_grown;
  logic signed [  PHASE_W:0] phase_held;
  logic signed [  PHASE_W:0] leak;
  logic signed [PHASE_W-1:0] phase_leaked;

  assign phase_grown = (PHASE_W + 1)'(phase_q) + (PHASE_W + 1)'($signed({dev, 8'h00}));
  assign leak = (PHASE_W + 1)'({1'b0, phase_leak});

  always_comb begin
    phase_held = phase_grown;
    if (phase_grown > PHASE_HIGH) phase_held = PHASE_HIGH;
    if (phase_grown < PHASE_LOW) phase_held = PHASE_LOW;

    phase_leaked = '0;
    if (phase_held > leak) phase_leaked = PHASE_W'(phase_held - leak);
    if (phase_held < -leak) phase_leaked = PHASE_W'(phase_held + leak);
  end

  // Window values; entries written before the last restart count as zero
  logic [NET_DEV_W-1:0] fast_q;
  logic [NET_DEV_W-1:0] slow_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index_q <= '0;
      fill_q        <= '0;
      run_sum_q     <= '0;
      phase_q       <= '0;
      fast_q        <= '0;
      slow_q        <= '0;
    end else if (clear) begin
      fill_q    <= '0;
      run_sum_q <= '0;
      phase_q   <= '0;
      fast_q    <= '0;
      slow_q    <= '0;
    end else if (dev_valid) begin
      write_index_q <= write_index_q + HIST_IDX_W'(1);
      if (fill_q != HIST_CNT_W'(HIST_DEPTH)) begin
        fill_q <= fill_q + HIST_CNT_W'(1);
      end
      run_sum_q <= sum_next;
      phase_q   <= phase_leaked;
      fast_q    <= sum_next - older[0];
      slow_q    <= sum_next - older[1];
    end
  end

  assign value[KIND_FAST]  = fast_q;
  assign value[KIND_SLOW]  = slow_q;
  assign value[KIND_PHASE] = NET_DEV_W'(phase_q >>> PHASE_FRAC_W);

  // Checks, reset in a compare cycle after a restart. No injection is taken in that cycle, so the
  // reset never drops a self-test answer.
  logic check_rst_n;

  assign check_rst_n = rst_n && !(compare && checks_clear);

  for (genvar kind = 0; kind < NET_KINDS; kind++) begin : g_kind
    logic                  take;
    logic [ NET_DEV_W-1:0] cmp_value;
    logic [ NET_DEV_W-1:0] magnitude;
    logic                  over_on_q;
    logic [SLOT_IDX_W-1:0] unused_first_slot;

    assign take      = inject && (inj_check == 2'(kind));
    assign cmp_value = compare ? value[kind] : inj_value;

    wtb_det_check u_check (
        .clk           (clk),
        .rst_n         (check_rst_n),
        .cmp_valid     (compare || take),
        .cmp_selftest  (!compare),
        .cmp_value     (cmp_value),
        .thr_on        (thr_on[kind]),
        .thr_off       (thr_off[kind]),
        .confirm_n     (confirm_n[kind]),
        .confirm_m     (confirm_m[kind]),
        .slot_index    (slot_index),
        .fault         (confirmed[kind]),
        .first_slot    (unused_first_slot),
        .selftest_done (inj_done[kind]),
        .selftest_over (inj_over[kind]),
        .selftest_under(inj_under[kind])
    );

    // Over ON for the vote, the compare of the check repeated on the evaluated value
    assign magnitude = value[kind][NET_DEV_W-1] ? -value[kind] : value[kind];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        over_on_q <= 1'b0;
      end else if (compare) begin
        over_on_q <= magnitude > NET_DEV_W'(thr_on[kind]);
      end
    end

    assign over_on[kind] = over_on_q;
  end

endmodule

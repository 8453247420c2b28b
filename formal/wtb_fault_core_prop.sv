// Proof harness of the fault core: confirmations, the log and the lockstep encoding, or with
// REACTIONS set the reactions alone, which proves faster on its own
module wtb_fault_core_prop
  import wtb_pkg::*;
#(
    parameter bit REACTIONS = 1'b0,
    localparam int unsigned ERR_PERIOD_W = $bits(cfg_reset().err_period)
) (
    input logic                          clk,
    input logic                          rst_n,
    input fault_vec_t                    fault_levels,
    input fault_cfg_t [     FAULT_N-1:0] fault_cfg,
    input logic       [ERR_PERIOD_W-1:0] err_period,
    input logic       [       SEV_W-1:0] err_sev,
    input logic       [        NS_W-1:0] time_ns,
    input fault_vec_t                    fault_clear,
    input logic                          log_retire,
    input logic       [   LOG_IDX_W-1:0] log_index
);

  localparam logic [LOG_IDX_W:0] LOG_FULL = (LOG_IDX_W + 1)'(LOG_DEPTH);

  // Main core and its inverted-state twin on the same inputs
  fault_vec_t                     status;
  fault_vec_t                     confirm;
  react_t                         react_level;
  logic                           log_we;
  fault_vec_t                     log_wvec;
  logic       [  LOG_IDX_W:0]     log_count;
  logic       [  LOG_OVF_W-1:0]   log_overflow;
  logic       [  LOG_SEQ_W-1:0]   log_wseq;
  logic       [  LOG_SEQ_W-1:0]   log_next_seq;
  logic                           error_out;
  logic       [FAULT_STATE_W-1:0] state_main;
  logic       [FAULT_STATE_W-1:0] state_twin;
  fault_vec_t                     status_twin;
  react_t                         react_twin;
  logic                           log_we_twin;
  logic                           error_out_twin;

  wtb_fault_core u_main (
      .clk               (clk),
      .rst_n             (rst_n),
      .fault_levels      (fault_levels),
      .fault_cfg         (fault_cfg),
      .err_period        (err_period),
      .err_sev           (err_sev),
      .time_ns           (time_ns),
      .fault_clear       (fault_clear),
      .log_retire        (log_retire),
      .log_index         (log_index),
      .status            (status),
      .live              (),
      .confirm           (confirm),
      .confirm_sensitive (),
      .react_level       (react_level),
      .failover_req_other(),
      .error_out         (error_out),
      .log_we            (log_we),
      .log_waddr         (),
      .log_wvec          (log_wvec),
      .log_wtime         (),
      .log_wseq          (log_wseq),
      .log_raddr         (),
      .log_rvalid        (),
      .log_count         (log_count),
      .log_overflow      (log_overflow),
      .log_next_seq      (log_next_seq),
      .state_out         (state_main)
  );

  wtb_fault_core #(
      .INVERT_STATE(1'b1)
  ) u_twin (
      .clk               (clk),
      .rst_n             (rst_n),
      .fault_levels      (fault_levels),
      .fault_cfg         (fault_cfg),
      .err_period        (err_period),
      .err_sev           (err_sev),
      .time_ns           (time_ns),
      .fault_clear       (fault_clear),
      .log_retire        (log_retire),
      .log_index         (log_index),
      .status            (status_twin),
      .live              (),
      .confirm           (),
      .confirm_sensitive (),
      .react_level       (react_twin),
      .failover_req_other(),
      .error_out         (error_out_twin),
      .log_we            (log_we_twin),
      .log_waddr         (),
      .log_wvec          (),
      .log_wtime         (),
      .log_wseq          (),
      .log_raddr         (),
      .log_rvalid        (),
      .log_count         (),
      .log_overflow      (),
      .log_next_seq      (),
      .state_out         (state_twin)
  );

  // The proof starts in reset
  logic started_q;

  wtb_prop_start u_start (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started_q)
  );

  // Reference of the enabled inputs and of the log counters
  fault_vec_t           armed;
  fault_vec_t           armed_q;
  fault_vec_t           rise_q;
  fault_vec_t           status_q;
  fault_vec_t           hold_q;
  logic                 safe_q;
  logic                 checking_q;
  logic [LOG_IDX_W:0]   count_q;
  logic [LOG_OVF_W-1:0] overflow_q;
  logic [LOG_SEQ_W-1:0] seq_q;
  logic                 log_retire_take;
  logic                 log_room;
  logic                 log_any;

  always_comb begin
    for (int unsigned i = 0; i < FAULT_N; i++) armed[i] = fault_levels[i] & fault_cfg[i].enable;
  end

  assign log_any = |confirm;
  assign log_retire_take = log_retire && log_count != '0;
  assign log_room = log_count != LOG_FULL || log_retire_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q    <= '0;
      rise_q     <= '0;
      status_q   <= '0;
      hold_q     <= '0;
      safe_q     <= 1'b0;
      checking_q <= 1'b0;
      count_q    <= '0;
      overflow_q <= '0;
      seq_q      <= '0;
    end else begin
      armed_q    <= armed;
      rise_q     <= armed & ~armed_q;
      status_q   <= status;
      hold_q     <= status & (fault_levels | ~fault_clear | confirm);
      safe_q     <= react_level.safe;
      checking_q <= 1'b1;
      count_q    <= log_count + (LOG_IDX_W + 1)'(log_we) - (LOG_IDX_W + 1)'(log_retire_take);
      seq_q      <= log_next_seq + LOG_SEQ_W'(log_we);
      overflow_q <= log_overflow;
      if (log_any && !log_room && log_overflow != '1) overflow_q <= log_overflow + 1'b1;
    end
  end

  // Reactions expected from the status bits and the live inputs, for a configuration that
  // held over the last edge
  fault_cfg_t [FAULT_N-1:0] fault_cfg_q;
  logic             cfg_stable;
  react_t           react_want;
  logic             failover_want_q;

  assign cfg_stable = fault_cfg == fault_cfg_q;

  always_comb begin
    react_want = '0;
    for (int unsigned i = 0; i < FAULT_N; i++) begin
      react_want.irq   |= status[i] & fault_cfg[i].react.irq;
      react_want.nmi   |= status[i] & fault_cfg[i].react.nmi;
      react_want.reset |= status[i] & fault_cfg[i].react.reset;
      react_want.safe  |= status[i] & fault_cfg[i].react.safe;
    end
  end

  always_ff @(posedge clk) begin
    fault_cfg_q     <= fault_cfg;
    failover_want_q <= 1'b0;
    for (int unsigned i = 0; i < FAULT_N; i++) begin
      if (armed[i] && fault_cfg[i].react.failover) failover_want_q <= 1'b1;
    end
  end

  // Properties, each one expression per clock
  always_ff @(posedge clk) begin
    if (started_q && rst_n && REACTIONS) begin
      // a confirmed fault has its status bit and its reactions in the same cycle
      if (checking_q) assert ((rise_q & ~status) == '0);
      if (checking_q && cfg_stable) assert (react_level.irq == react_want.irq);
      if (checking_q && cfg_stable) assert (react_level.nmi == react_want.nmi);
      if (checking_q && cfg_stable) assert (react_level.reset == react_want.reset);
      if (checking_q && cfg_stable) assert (!react_want.safe || react_level.safe);
      // the failover request follows the enabled live inputs one edge later
      if (checking_q && cfg_stable) assert (react_level.failover == failover_want_q);
    end
    if (started_q && rst_n && !REACTIONS) begin
      // a confirmation is the rising edge of the enabled input
      assert (confirm == rise_q);
      // status rises only with a confirmation and falls only by a W1C of a low input
      if (checking_q) assert ((status & ~status_q & ~confirm) == '0);
      if (checking_q) assert ((hold_q & ~status) == '0);
      // each cycle with a confirmation writes one entry, or counts one overflow
      assert (!(log_any && log_room) || (log_we && log_wvec == confirm && log_wseq == log_next_seq));
      assert (!log_we || log_any);
      assert (log_count <= LOG_FULL);
      if (checking_q) assert (log_count == count_q);
      if (checking_q) assert (log_overflow == overflow_q);
      if (checking_q) assert (log_next_seq == seq_q);
      // safe state holds until reset
      if (checking_q) assert (!safe_q || react_level.safe);
      // the inverted twin answers the same and never holds the same state bits
      assert (status_twin == status && react_twin == react_level);
      assert (log_we_twin == log_we && error_out_twin == error_out);
      assert (state_twin == state_main);
    end
  end

endmodule
